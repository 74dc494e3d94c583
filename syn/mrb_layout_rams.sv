module mrb_layout_rams #(
    localparam int unsigned ShallowDepth = 128,
    localparam int unsigned ShallowWidth = 64,
    localparam int unsigned DeepDepth = 256,
    localparam int unsigned DeepWidth = 32,
    localparam int unsigned File32Width = 138,
    localparam int unsigned File64Width = 72,
    localparam int unsigned File128Width = 40,
    localparam int unsigned StepWidth = 10,
    localparam int unsigned SignatureWidth = 32
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      run,
    output logic [SignatureWidth-1:0] signature
);

  // The arrays are driven from a step counter and read back into a folded
  // signature, so the macros are placed and routed without hundreds of ports.
  localparam int unsigned ReadWidth = ShallowWidth + DeepWidth + File32Width + File64Width +
      File128Width;
  localparam int unsigned DataWidth = File32Width;

  typedef logic [StepWidth-1:0] step_t;
  typedef logic [DataWidth-1:0] data_t;

  step_t step_q;
  logic access_q;
  logic write_q;
  logic [StepWidth-2:0] addr_q;
  data_t wdata_q;
  logic [ShallowWidth-1:0] shallow_rdata;
  logic [DeepWidth-1:0] deep_rdata;
  logic [File32Width-1:0] file32_rdata;
  logic [File64Width-1:0] file64_rdata;
  logic [File128Width-1:0] file128_rdata;
  logic read_pending_q;
  logic read_valid_q;
  logic [ReadWidth-1:0] read_q;
  logic [SignatureWidth-1:0] folded;
  logic [SignatureWidth-1:0] signature_q;

  // step counter and access controls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q   <= '0;
      access_q <= 1'b0;
      write_q  <= 1'b0;
    end else begin
      if (run) step_q <= step_q + 1'b1;
      access_q <= run;
      write_q  <= step_q[StepWidth-1];
    end
  end

  always_ff @(posedge clk) begin
    addr_q  <= step_q[StepWidth-2:0];
    wdata_q <= data_t'({(DataWidth / StepWidth + 1) {step_q}});
  end

  // one array on each macro kind
  mrb_ram_sp #(
      .Width(ShallowWidth),
      .Depth(ShallowDepth)
  ) u_shallow (
      .clk   (clk),
      .enable(access_q),
      .write (write_q),
      .addr  (addr_q[$clog2(ShallowDepth)-1:0]),
      .wdata (wdata_q[ShallowWidth-1:0]),
      .rdata (shallow_rdata)
  );

  mrb_ram_sp #(
      .Width(DeepWidth),
      .Depth(DeepDepth)
  ) u_deep (
      .clk   (clk),
      .enable(access_q),
      .write (write_q),
      .addr  (addr_q[$clog2(DeepDepth)-1:0]),
      .wdata (wdata_q[DeepWidth-1:0]),
      .rdata (deep_rdata)
  );

  mrb_ram_1r1w #(
      .Width(File32Width),
      .Depth(32)
  ) u_file32 (
      .clk         (clk),
      .read_enable (access_q && !write_q),
      .read_addr   (addr_q[4:0]),
      .rdata       (file32_rdata),
      .write_enable(access_q && write_q),
      .write_addr  (addr_q[StepWidth-2-:5]),
      .wdata       (wdata_q[File32Width-1:0])
  );

  mrb_ram_1r1w #(
      .Width(File64Width),
      .Depth(64)
  ) u_file64 (
      .clk         (clk),
      .read_enable (access_q && !write_q),
      .read_addr   (addr_q[5:0]),
      .rdata       (file64_rdata),
      .write_enable(access_q && write_q),
      .write_addr  (addr_q[StepWidth-2-:6]),
      .wdata       (wdata_q[File64Width-1:0])
  );

  mrb_ram_1r1w #(
      .Width(File128Width),
      .Depth(128)
  ) u_file128 (
      .clk         (clk),
      .read_enable (access_q && !write_q),
      .read_addr   (addr_q[6:0]),
      .rdata       (file128_rdata),
      .write_enable(access_q && write_q),
      .write_addr  (addr_q[StepWidth-2-:7]),
      .wdata       (wdata_q[File128Width-1:0])
  );

  // read data folded into the signature
  always_comb begin
    folded = signature_q;
    for (int bit_index = 0; bit_index < ReadWidth; bit_index++) begin
      folded[bit_index%SignatureWidth] ^= read_q[bit_index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      read_valid_q   <= 1'b0;
      signature_q    <= '0;
    end else begin
      read_pending_q <= access_q && !write_q;
      read_valid_q   <= read_pending_q;
      if (read_valid_q) signature_q <= folded;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending_q) begin
      read_q <= {shallow_rdata, deep_rdata, file32_rdata, file64_rdata, file128_rdata};
    end
  end

  assign signature = signature_q;

endmodule

module mrb_layout_rams #(
    localparam int unsigned ShallowDepth = 128,
    localparam int unsigned ShallowWidth = 64,
    localparam int unsigned DeepDepth = 256,
    localparam int unsigned DeepWidth = 32,
    localparam int unsigned File32Width = 138,
    localparam int unsigned File64Width = 72,
    localparam int unsigned File128Width = 40
) (
    input logic clk,
    input logic rst_n,
    input logic shallow_enable,
    input logic shallow_write,
    input logic [$clog2(ShallowDepth)-1:0] shallow_addr,
    input logic [ShallowWidth-1:0] shallow_wdata,
    output logic [ShallowWidth-1:0] shallow_rdata,
    input logic deep_enable,
    input logic deep_write,
    input logic [$clog2(DeepDepth)-1:0] deep_addr,
    input logic [DeepWidth-1:0] deep_wdata,
    output logic [DeepWidth-1:0] deep_rdata,
    input logic file32_read,
    input logic [$clog2(32)-1:0] file32_read_addr,
    output logic [File32Width-1:0] file32_rdata,
    input logic file32_write,
    input logic [$clog2(32)-1:0] file32_write_addr,
    input logic [File32Width-1:0] file32_wdata,
    input logic file64_read,
    input logic [$clog2(64)-1:0] file64_read_addr,
    output logic [File64Width-1:0] file64_rdata,
    input logic file64_write,
    input logic [$clog2(64)-1:0] file64_write_addr,
    input logic [File64Width-1:0] file64_wdata,
    input logic file128_read,
    input logic [$clog2(128)-1:0] file128_read_addr,
    output logic [File128Width-1:0] file128_rdata,
    input logic file128_write,
    input logic [$clog2(128)-1:0] file128_write_addr,
    input logic [File128Width-1:0] file128_wdata
);

  // every macro pin sits behind a register, as in the units
  logic shallow_enable_q;
  logic shallow_write_q;
  logic [$clog2(ShallowDepth)-1:0] shallow_addr_q;
  logic [ShallowWidth-1:0] shallow_wdata_q;
  logic [ShallowWidth-1:0] shallow_rdata_raw;
  logic deep_enable_q;
  logic deep_write_q;
  logic [$clog2(DeepDepth)-1:0] deep_addr_q;
  logic [DeepWidth-1:0] deep_wdata_q;
  logic [DeepWidth-1:0] deep_rdata_raw;
  logic file32_read_q;
  logic [$clog2(32)-1:0] file32_read_addr_q;
  logic file32_write_q;
  logic [$clog2(32)-1:0] file32_write_addr_q;
  logic [File32Width-1:0] file32_wdata_q;
  logic [File32Width-1:0] file32_rdata_raw;
  logic file64_read_q;
  logic [$clog2(64)-1:0] file64_read_addr_q;
  logic file64_write_q;
  logic [$clog2(64)-1:0] file64_write_addr_q;
  logic [File64Width-1:0] file64_wdata_q;
  logic [File64Width-1:0] file64_rdata_raw;
  logic file128_read_q;
  logic [$clog2(128)-1:0] file128_read_addr_q;
  logic file128_write_q;
  logic [$clog2(128)-1:0] file128_write_addr_q;
  logic [File128Width-1:0] file128_wdata_q;
  logic [File128Width-1:0] file128_rdata_raw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shallow_enable_q <= 1'b0;
      shallow_write_q <= 1'b0;
      deep_enable_q <= 1'b0;
      deep_write_q <= 1'b0;
      file32_read_q <= 1'b0;
      file32_write_q <= 1'b0;
      file64_read_q <= 1'b0;
      file64_write_q <= 1'b0;
      file128_read_q <= 1'b0;
      file128_write_q <= 1'b0;
    end else begin
      shallow_enable_q <= shallow_enable;
      shallow_write_q <= shallow_write;
      deep_enable_q <= deep_enable;
      deep_write_q <= deep_write;
      file32_read_q <= file32_read;
      file32_write_q <= file32_write;
      file64_read_q <= file64_read;
      file64_write_q <= file64_write;
      file128_read_q <= file128_read;
      file128_write_q <= file128_write;
    end
  end

  always_ff @(posedge clk) begin
    shallow_addr_q       <= shallow_addr;
    shallow_wdata_q      <= shallow_wdata;
    shallow_rdata        <= shallow_rdata_raw;
    deep_addr_q          <= deep_addr;
    deep_wdata_q         <= deep_wdata;
    deep_rdata           <= deep_rdata_raw;
    file32_read_addr_q   <= file32_read_addr;
    file32_write_addr_q  <= file32_write_addr;
    file32_wdata_q       <= file32_wdata;
    file32_rdata         <= file32_rdata_raw;
    file64_read_addr_q   <= file64_read_addr;
    file64_write_addr_q  <= file64_write_addr;
    file64_wdata_q       <= file64_wdata;
    file64_rdata         <= file64_rdata_raw;
    file128_read_addr_q  <= file128_read_addr;
    file128_write_addr_q <= file128_write_addr;
    file128_wdata_q      <= file128_wdata;
    file128_rdata        <= file128_rdata_raw;
  end

  mrb_ram_sp #(
      .Width(ShallowWidth),
      .Depth(ShallowDepth)
  ) u_shallow (
      .clk   (clk),
      .enable(shallow_enable_q),
      .write (shallow_write_q),
      .addr  (shallow_addr_q),
      .wdata (shallow_wdata_q),
      .rdata (shallow_rdata_raw)
  );

  mrb_ram_sp #(
      .Width(DeepWidth),
      .Depth(DeepDepth)
  ) u_deep (
      .clk   (clk),
      .enable(deep_enable_q),
      .write (deep_write_q),
      .addr  (deep_addr_q),
      .wdata (deep_wdata_q),
      .rdata (deep_rdata_raw)
  );

  mrb_ram_1r1w #(
      .Width(File32Width),
      .Depth(32)
  ) u_file32 (
      .clk         (clk),
      .read_enable (file32_read_q),
      .read_addr   (file32_read_addr_q),
      .rdata       (file32_rdata_raw),
      .write_enable(file32_write_q),
      .write_addr  (file32_write_addr_q),
      .wdata       (file32_wdata_q)
  );

  mrb_ram_1r1w #(
      .Width(File64Width),
      .Depth(64)
  ) u_file64 (
      .clk         (clk),
      .read_enable (file64_read_q),
      .read_addr   (file64_read_addr_q),
      .rdata       (file64_rdata_raw),
      .write_enable(file64_write_q),
      .write_addr  (file64_write_addr_q),
      .wdata       (file64_wdata_q)
  );

  mrb_ram_1r1w #(
      .Width(File128Width),
      .Depth(128)
  ) u_file128 (
      .clk         (clk),
      .read_enable (file128_read_q),
      .read_addr   (file128_read_addr_q),
      .rdata       (file128_rdata_raw),
      .write_enable(file128_write_q),
      .write_addr  (file128_write_addr_q),
      .wdata       (file128_wdata_q)
  );

endmodule

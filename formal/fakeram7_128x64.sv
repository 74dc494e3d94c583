// the RAM wrapper maps the follower store onto this macro under SYNTHESIS, and the dedup proof
// follows a request through it, so it is modeled rather than cut
module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] memory_q[128];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory_q[addr_in] <= wd_in;
      end else begin
        rd_out <= memory_q[addr_in];
      end
    end
  end

endmodule

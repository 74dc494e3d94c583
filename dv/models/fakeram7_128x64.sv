module fakeram7_128x64 #(
    localparam int unsigned Width = 64,
    localparam int unsigned Depth = 128,
    localparam int unsigned AddrWidth = 7
) (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [AddrWidth-1:0] addr_in,
    input logic [Width-1:0] wd_in,
    output logic [Width-1:0] rd_out
);

  // a read updates rd_out after the clock edge, a write or idle cycle holds it
  logic [Width-1:0] memory_q[Depth];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory_q[addr_in] <= wd_in;
      end else begin
        rd_out <= memory_q[addr_in];
      end
    end
  end

  mrb_fakeram7_128x64_access_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}));

endmodule

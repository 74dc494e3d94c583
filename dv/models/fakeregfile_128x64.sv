module fakeregfile_128x64 #(
    localparam int unsigned Width = 64,
    localparam int unsigned Depth = 128,
    localparam int unsigned AddrWidth = 7
) (
    input logic rclk,
    input logic ren_in,
    input logic [AddrWidth-1:0] raddr_in,
    output logic [Width-1:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [AddrWidth-1:0] waddr_in,
    input logic [Width-1:0] wdata_in,
    input logic [Width-1:0] wmask_in
);

  // a read in the cycle of a write to the same row returns the old row
  logic [Width-1:0] memory_q[Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= memory_q[raddr_in];
  end

  mrb_fakeregfile_128x64_read_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in));
  mrb_fakeregfile_128x64_write_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown({waddr_in, wmask_in}));

endmodule

module mrb_ram_1r1w #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 read_enable,
    input  logic [AddrWidth-1:0] read_addr,
    output logic [    Width-1:0] rdata,
    input  logic                 write_enable,
    input  logic [AddrWidth-1:0] write_addr,
    input  logic [    Width-1:0] wdata
);

  // one read and one write port, one cycle read latency, as the fakeregfile macros
  logic [Width-1:0] memory_q[Depth];

  always_ff @(posedge clk) begin
    if (write_enable) memory_q[write_addr] <= wdata;
    if (read_enable) rdata <= memory_q[read_addr];
  end

`ifndef SYNTHESIS
  mrb_ram_1r1w_addr_known :
  assert property (@(posedge clk) read_enable |-> !$isunknown(read_addr));
  mrb_ram_1r1w_write_known :
  assert property (@(posedge clk) write_enable |-> !$isunknown(write_addr));
`endif

endmodule

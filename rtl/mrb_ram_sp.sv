module mrb_ram_sp #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 256,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 enable,
    input  logic                 write,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    output logic [    Width-1:0] rdata
);

  // single port, no write mask, one cycle read latency, as the fakeram macros
  logic [Width-1:0] memory_q[Depth];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        memory_q[addr] <= wdata;
      end else begin
        rdata <= memory_q[addr];
      end
    end
  end

`ifndef SYNTHESIS
  mrb_ram_sp_addr_known :
  assert property (@(posedge clk) enable |-> !$isunknown({write, addr}));
  mrb_ram_sp_addr_range :
  assert property (@(posedge clk) enable |-> 32'(addr) < Depth);
`endif

endmodule

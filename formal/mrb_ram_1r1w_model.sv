// Stands in for the RAM wrapper in the proofs. The storage is a packed array, so the
// harness can name each word in its invariants, and a read returns the word as it stood
// before a write in the same cycle, as the wrapper does.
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

  logic [Depth-1:0][Width-1:0] memory_q;

  always_ff @(posedge clk) begin
    if (write_enable) memory_q[write_addr] <= wdata;
    if (read_enable) rdata <= memory_q[read_addr];
  end

endmodule

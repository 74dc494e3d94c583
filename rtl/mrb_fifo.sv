module mrb_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
    parameter bit PushNeverWaits = 1'b0,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  T                      push_data,
    input  logic                  push_valid,
    output logic                  push_ready,
    output T                      pop_data,
    output logic                  pop_valid,
    input  logic                  pop_ready,
    output logic [CountWidth-1:0] count
);

  localparam int unsigned PtrWidth = Depth > 1 ? $clog2(Depth) : 1;

  T                      storage_q   [Depth];
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [  PtrWidth-1:0] write_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic                  push;
  logic                  pop;

  assign push_ready = count_q != CountWidth'(Depth);
  assign pop_valid = count_q != '0;
  assign pop_data = storage_q[read_ptr_q];
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;
  assign count = count_q;

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    return ptr == PtrWidth'(Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push) write_ptr_q <= next_ptr(write_ptr_q);
      if (pop) read_ptr_q <= next_ptr(read_ptr_q);
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // data storage is not reset
  always_ff @(posedge clk) begin
    if (push) storage_q[write_ptr_q] <= push_data;
  end

`ifndef SYNTHESIS
  mrb_fifo_valid_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && !pop_ready |=> pop_valid);
`endif

  // The proofs read the RTL with SYNTHESIS and FORMAL defined, so the checks below are kept
  // visible to them as well, each as one clocked expression.
`ifndef SYNTHESIS
  `define MRB_FIFO_CHECKS
`elsif FORMAL
  `define MRB_FIFO_CHECKS
`endif

`ifdef MRB_FIFO_CHECKS
  logic [PtrWidth:0] filled_end;

  assign filled_end = (PtrWidth + 1)'(read_ptr_q) + (PtrWidth + 1)'(count_q);

  // a producer that never waits must find room at every push
  mrb_fifo_push_room :
  assert property (@(posedge clk) !rst_n || !PushNeverWaits || !push_valid || push_ready);
  mrb_fifo_count_pointers :
  assert property (@(posedge clk) !rst_n || count_q <= CountWidth'(Depth) &&
      write_ptr_q == PtrWidth'(filled_end >= (PtrWidth + 1)'(Depth) ?
      filled_end - (PtrWidth + 1)'(Depth) : filled_end));
  `undef MRB_FIFO_CHECKS
`endif

endmodule

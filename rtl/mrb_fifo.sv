module mrb_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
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
  mrb_fifo_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountWidth'(Depth));
  mrb_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && !push_ready |-> !push);
  mrb_fifo_valid_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && !pop_ready |=> pop_valid);
`endif

endmodule

module mrb_optim_free #(
    parameter int unsigned Count = 128,
    localparam int unsigned IndexWidth = Count > 1 ? $clog2(Count) : 1,
    localparam int unsigned CountWidth = $clog2(Count + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  take,
    output logic [IndexWidth-1:0] take_index,
    input  logic                  give,
    input  logic [IndexWidth-1:0] give_index,
    output logic [CountWidth-1:0] free
);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;

  // Indices never taken since reset come from a counter and returned ones from the queue, so
  // the list starts full with only its control state reset.
  count_t fresh_q;
  logic   fresh;
  index_t returned;
  count_t returned_count;

  assign fresh = fresh_q != count_t'(Count);

  mrb_fifo #(
      .T             (index_t),
      .Depth         (Count),
      .PushNeverWaits(1'b1)
  ) u_returned (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (give_index),
      .push_valid(give),
      .push_ready(),
      .pop_data  (returned),
      .pop_valid (),
      .pop_ready (take && !fresh),
      .count     (returned_count)
  );

  assign take_index = fresh ? index_t'(fresh_q) : returned;
  assign free = count_t'(Count) - fresh_q + returned_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (take && fresh) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

`ifndef SYNTHESIS
  logic [Count-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      if (give) held_q[give_index] <= 1'b0;
      if (take) held_q[take_index] <= 1'b1;
    end
  end

  mrb_optim_free_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> free != '0 && !held_q[take_index]);
  mrb_optim_free_give :
  assert property (@(posedge clk) disable iff (!rst_n) give |-> held_q[give_index]);
  mrb_optim_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free == count_t'(Count - $countones(
      held_q
  )));
`endif

endmodule

module mrb_out_credit
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbTrainCfg,
    parameter int unsigned Queues = Cfg.num_queues
) (
    input logic clk,
    input logic rst_n,
    input opt_need_t [Queues-1:0] head_need,
    input logic [Queues-1:0] head_pipe,
    input logic [Queues-1:0] head_moved,
    input logic take_valid,
    input queue_t take_queue,
    input logic credit_valid,
    input opt_credit_t credit,
    input logic grad_done_valid,
    input queue_t grad_done_queue,
    output logic [Queues-1:0] fit
);

  localparam int unsigned NumTickets = Cfg.optim_rows;
  localparam int unsigned GradBlocks = opt_grad_ring_blocks(Cfg.optim_beats);
  localparam int unsigned RowBlocks = opt_row_ring_blocks(Cfg.optim_beats);
  localparam int unsigned TicketCountWidth = $clog2(NumTickets + 1);
  localparam int unsigned GradCountWidth = $clog2(GradBlocks + 1);
  localparam int unsigned RowCountWidth = $clog2(RowBlocks + 1);
  localparam int unsigned IdleCountWidth = $clog2(Queues + 1);
  // skipped headers give their ticket back before their done, so a queue can hold more
  // segments than there are tickets
  localparam int unsigned SegmentCountWidth = $clog2(NumTickets) + 3;

  // space kept for queues with no segment in the optimizer, an FP32 row of the widest dimension
  localparam opt_need_t WidestNeed = opt_need_of(FmtFp32, dim_t'(MaxDim));
  localparam int unsigned WidestGrad = 32'(WidestNeed.grad);
  localparam int unsigned WidestRow = 32'(WidestNeed.row);
  localparam int unsigned ReserveGrad = WidestGrad < GradBlocks ? WidestGrad : GradBlocks;
  localparam int unsigned ReserveRow = WidestRow < RowBlocks ? WidestRow : RowBlocks;

  typedef logic [TicketCountWidth-1:0] ticket_count_t;
  typedef logic [GradCountWidth-1:0] grad_count_t;
  typedef logic [RowCountWidth-1:0] row_count_t;
  typedef logic [IdleCountWidth-1:0] idle_count_t;
  typedef logic [SegmentCountWidth-1:0] segment_count_t;

  // free optimizer space less the headers sent
  ticket_count_t                 tickets_q;
  grad_count_t                   grad_q;
  row_count_t     [NumPorts-1:0] row_q;

  logic                          take_q;
  opt_need_t                     take_need_q;
  logic                          take_pipe_q;
  logic           [  Queues-1:0] fit_now;

  // segments in the optimizer per queue
  segment_count_t [  Queues-1:0] segments_q;
  logic           [  Queues-1:0] idle;
  logic           [  Queues-1:0] take_at;
  logic           [  Queues-1:0] done_at;
  logic                          going_idle;
  logic                          going_idle_q;
  idle_count_t                   idle_count;
  idle_count_t                   idle_count_q;
  logic                          take_busy_q;

  // free space above the reserve
  logic                          grad_short;
  grad_count_t                   grad_spare;
  logic           [NumPorts-1:0] row_short;
  row_count_t     [NumPorts-1:0] row_spare;
  logic                          reserve_open;

  always_comb begin
    going_idle = 1'b0;
    for (int q = 0; q < Queues; q++) begin
      idle[q] = segments_q[q] == '0;
      take_at[q] = take_valid && take_queue == queue_t'(q);
      done_at[q] = grad_done_valid && grad_done_queue == queue_t'(q);
      going_idle = going_idle || done_at[q] && !take_at[q] && segments_q[q] == segment_count_t'(1);
    end
  end

  assign idle_count = idle_count_t'($countones(idle));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segments_q   <= '0;
      idle_count_q <= idle_count_t'(Queues);
      going_idle_q <= 1'b0;
    end else begin
      for (int q = 0; q < Queues; q++) begin
        segments_q[q] <= segments_q[q] + segment_count_t'(take_at[q]) -
            segment_count_t'(done_at[q]);
      end
      idle_count_q <= idle_count;
      going_idle_q <= going_idle;
    end
  end

  always_comb begin
    {grad_short, grad_spare} = {1'b0, grad_q} - {1'b0, grad_count_t'(ReserveGrad)};
    for (int p = 0; p < NumPorts; p++) begin
      {row_short[p], row_spare[p]} = {1'b0, row_q[p]} - {1'b0, row_count_t'(ReserveRow)};
    end
  end

  // The idle count lags the segment counts by a cycle, so a busy queue's fit is also held low
  // for two cycles after a queue becomes idle. A busy queue is then never judged on a stale count.
  assign reserve_open = 32'(tickets_q) > 32'(idle_count_q) && !going_idle && !going_idle_q;

  always_comb begin
    for (int q = 0; q < Queues; q++) begin
      logic room;
      logic kept;
      room = tickets_q != '0 && grad_q >= grad_count_t'(head_need[q].grad) &&
          row_q[head_pipe[q]] >= row_count_t'(head_need[q].row);
      kept = reserve_open && (idle_count_q == '0 ||
          !grad_short && grad_spare >= grad_count_t'(head_need[q].grad) &&
          !row_short[head_pipe[q]] && row_spare[head_pipe[q]] >= row_count_t'(head_need[q].row));
      fit_now[q] = room && (idle[q] || kept);
    end
  end

  // A take lands a cycle after the select and the fit is registered, so a fit is held low for
  // two cycles after a take and for a cycle after its queue's head moves. It is never stale then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q      <= 1'b0;
      take_need_q <= '0;
      take_pipe_q <= 1'b0;
      take_busy_q <= 1'b0;
      fit         <= '0;
    end else begin
      take_q <= take_valid;
      if (take_valid) begin
        take_need_q <= head_need[take_queue];
        take_pipe_q <= head_pipe[take_queue];
        take_busy_q <= !idle[take_queue];
      end
      fit <= take_valid || take_q ? '0 : fit_now & ~head_moved;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tickets_q <= ticket_count_t'(NumTickets);
      grad_q    <= grad_count_t'(GradBlocks);
      row_q     <= {NumPorts{row_count_t'(RowBlocks)}};
    end else begin
      tickets_q <= tickets_q - ticket_count_t'(take_q) +
          (credit_valid ? ticket_count_t'(credit.tickets) : '0);
      grad_q <= grad_q - (take_q ? grad_count_t'(take_need_q.grad) : '0) +
          (credit_valid ? grad_count_t'(credit.grad) : '0);
      for (int p = 0; p < NumPorts; p++) begin
        row_q[p] <= row_q[p] - (take_q && take_pipe_q == 1'(p) ? row_count_t'(take_need_q.row) : '0) +
            (credit_valid ? row_count_t'(credit.row[p]) : '0);
      end
    end
  end

`ifndef SYNTHESIS
  mrb_out_credit_take_fit :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> fit[take_queue]);
  mrb_out_credit_take_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_q |-> tickets_q != '0 && grad_q >= grad_count_t'(take_need_q.grad) &&
      row_q[take_pipe_q] >= row_count_t'(take_need_q.row));
  mrb_out_credit_take_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_q && take_busy_q |-> 32'(tickets_q) > 32'(idle_count_q) && (idle_count_q == '0 ||
      32'(grad_q) >= 32'(take_need_q.grad) + ReserveGrad &&
      32'(row_q[take_pipe_q]) >= 32'(take_need_q.row) + ReserveRow));
  mrb_out_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(tickets_q) <= NumTickets && 32'(grad_q) <= GradBlocks &&
      32'(row_q[0]) <= RowBlocks && 32'(row_q[1]) <= RowBlocks);
  mrb_out_credit_done_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      grad_done_valid |-> 32'(grad_done_queue) < Queues && segments_q[grad_done_queue] != '0);
  mrb_out_credit_segment_bound :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> segments_q[take_queue] != '1);
`endif

endmodule

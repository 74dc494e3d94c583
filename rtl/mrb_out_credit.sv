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
    output logic [Queues-1:0] fit
);

  localparam int unsigned NumTickets = Cfg.optim_rows;
  localparam int unsigned GradBlocks = opt_grad_ring_blocks(Cfg.optim_beats);
  localparam int unsigned RowBlocks = opt_row_ring_blocks(Cfg.optim_beats);
  localparam int unsigned TicketCountWidth = $clog2(NumTickets + 1);
  localparam int unsigned GradCountWidth = $clog2(GradBlocks + 1);
  localparam int unsigned RowCountWidth = $clog2(RowBlocks + 1);

  typedef logic [TicketCountWidth-1:0] ticket_count_t;
  typedef logic [GradCountWidth-1:0] grad_count_t;
  typedef logic [RowCountWidth-1:0] row_count_t;

  // free optimizer space less the headers sent
  ticket_count_t                  tickets_q;
  grad_count_t                    grad_q;
  row_count_t    [  NumPorts-1:0] row_q;

  logic                           take_q;
  opt_need_t                      take_need_q;
  logic                           take_pipe_q;
  logic          [    Queues-1:0] fit_now;

  always_comb begin
    for (int q = 0; q < Queues; q++) begin
      fit_now[q] = tickets_q != '0 && grad_q >= grad_count_t'(head_need[q].grad) &&
          row_q[head_pipe[q]] >= row_count_t'(head_need[q].row);
    end
  end

  // A take lands a cycle after the select and the fit is registered, so a fit is held low for
  // two cycles after a take and for a cycle after its queue's head moves. It is never stale then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q      <= 1'b0;
      take_need_q <= '0;
      take_pipe_q <= 1'b0;
      fit         <= '0;
    end else begin
      take_q <= take_valid;
      if (take_valid) begin
        take_need_q <= head_need[take_queue];
        take_pipe_q <= head_pipe[take_queue];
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
  mrb_out_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(tickets_q) <= NumTickets && 32'(grad_q) <= GradBlocks &&
      32'(row_q[0]) <= RowBlocks && 32'(row_q[1]) <= RowBlocks);
`endif

endmodule

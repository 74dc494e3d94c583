module mrb_out_credit_formal
  import mrb_pkg::*;
(
    input logic clk,
    input opt_need_t [3:0] head_need,
    input logic [3:0] head_pipe,
    input logic [3:0] head_moved,
    input logic take_valid,
    input queue_t take_queue,
    input logic arrive,
    input logic arrive_skip,
    input logic free_ticket,
    input logic free_grad,
    input logic [1:0] free_row,
    input logic done_valid,
    input queue_t done_queue
);

  localparam mrb_cfg_t Cfg = MrbLayoutCfg;
  localparam int unsigned Queues = 4;
  localparam int unsigned NumTickets = Cfg.optim_rows;
  localparam int unsigned GradBlocks = opt_grad_ring_blocks(Cfg.optim_beats);
  localparam int unsigned RowBlocks = opt_row_ring_blocks(Cfg.optim_beats);
  localparam int unsigned Depth = NumTickets + 1;
  localparam int unsigned IndexWidth = $clog2(Depth);
  localparam int unsigned SkipDepth = 4;
  localparam opt_need_t WidestNeed = opt_need_of(FmtFp32, dim_t'(MaxDim));
  localparam int unsigned WidestGrad = 32'(WidestNeed.grad);
  localparam int unsigned WidestRow = 32'(WidestNeed.row);
  localparam int unsigned ReserveGrad = WidestGrad < GradBlocks ? WidestGrad : GradBlocks;
  localparam int unsigned ReserveRow = WidestRow < RowBlocks ? WidestRow : RowBlocks;

  typedef struct packed {
    opt_need_t need;
    logic      pipe;
  } header_t;

  logic rst_n;
  logic reset_done_q = 1'b0;

  logic [Queues-1:0] fit;
  logic credit_valid;
  opt_credit_t credit;

  // reset in the first cycle only
  always_ff @(posedge clk) reset_done_q <= 1'b1;
  assign rst_n = reset_done_q;

  mrb_out_credit #(
      .Cfg   (Cfg),
      .Queues(Queues)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_need      (head_need),
      .head_pipe      (head_pipe),
      .head_moved     (head_moved),
      .take_valid     (take_valid),
      .take_queue     (take_queue),
      .credit_valid   (credit_valid),
      .credit         (credit),
      .grad_done_valid(done_valid),
      .grad_done_queue(done_queue),
      .fit            (fit)
  );

  // headers sent and not yet decided, in order
  header_t sent_q[Depth];
  logic [IndexWidth:0] sent_count_q;

  // optimizer space in use, as mrb_optim counts it
  int unsigned used_tickets_q;
  int unsigned used_grad_q;
  int unsigned used_row_q[NumPorts];

  // space given back in flight to the unit
  int unsigned back_tickets;
  int unsigned back_grad;
  int unsigned back_row[NumPorts];

  header_t taken;
  header_t taken_q;
  logic taken_valid_q;
  header_t decided;
  logic decide;
  logic ticket_back;
  logic grad_back;
  logic [NumPorts-1:0] row_back;

  assign taken = '{need: head_need[take_queue], pipe: head_pipe[take_queue]};
  assign decided = sent_q[0];
  assign decide = arrive && sent_count_q != '0;
  assign ticket_back = free_ticket && used_tickets_q != 0;
  assign grad_back = free_grad && used_grad_q != 0;
  for (genvar p = 0; p < NumPorts; p++) begin : g_row_back
    assign row_back[p] = free_row[p] && used_row_q[p] != 0;
  end

  // mrb_out: the head of a queue is stable until it moves, and the select takes only a fitting
  // head of a queue within the configuration, which moves it
  always_comb begin
    assume (32'(take_queue) < Queues);
    if (take_valid) assume (fit[take_queue] && head_moved[take_queue]);
    for (int q = 0; q < Queues; q++) begin
      assume (32'(head_need[q].grad) <= GradBlocks && 32'(head_need[q].row) <= RowBlocks);
    end
  end

  logic [Queues-1:0] moved_q;
  opt_need_t [Queues-1:0] need_q;
  logic [Queues-1:0] pipe_q;

  always_ff @(posedge clk) begin
    taken_valid_q <= rst_n && take_valid;
    taken_q <= taken;
    moved_q <= head_moved;
    need_q  <= head_need;
    pipe_q  <= head_pipe;
  end

  always_comb begin
    if (reset_done_q) begin
      for (int q = 0; q < Queues; q++) begin
        if (!moved_q[q]) assume (head_need[q] == need_q[q] && head_pipe[q] == pipe_q[q]);
      end
    end
  end

  // mrb_optim: a skipped header gives its space back at once, a decided one a ticket and a
  // block of each ring at a time, in any order
  always_comb begin
    back_tickets = 0;
    back_grad = 0;
    back_row[0] = 0;
    back_row[1] = 0;
    if (credit_valid) begin
      back_tickets = 32'(credit.tickets);
      back_grad = 32'(credit.grad);
      back_row[0] = 32'(credit.row[0]);
      back_row[1] = 32'(credit.row[1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_count_q <= '0;
      used_tickets_q <= 0;
      used_grad_q <= 0;
      used_row_q[0] <= 0;
      used_row_q[1] <= 0;
      credit_valid <= 1'b0;
      credit <= '0;
      for (int i = 0; i < Depth; i++) sent_q[i] <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (decide) sent_q[i] <= i + 1 < Depth ? sent_q[i+1] : '0;
      end
      if (taken_valid_q) sent_q[32'(sent_count_q)-32'(decide)] <= taken_q;
      sent_count_q <= sent_count_q + (IndexWidth + 1)'(taken_valid_q) - (IndexWidth + 1)'(decide);

      used_tickets_q <= used_tickets_q + 32'(decide && !arrive_skip) - 32'(ticket_back);
      used_grad_q <= used_grad_q + (decide && !arrive_skip ? 32'(decided.need.grad) : 0) -
          32'(grad_back);
      for (int p = 0; p < NumPorts; p++) begin
        used_row_q[p] <= used_row_q[p] +
            (decide && !arrive_skip && decided.pipe == 1'(p) ? 32'(decided.need.row) : 0) -
            32'(row_back[p]);
      end

      credit_valid <= (decide && arrive_skip) || ticket_back || grad_back || row_back != '0;
      credit.tickets <= 2'(decide && arrive_skip) + 2'(ticket_back);
      credit.grad <= (decide && arrive_skip ? credit_blocks_t'(decided.need.grad) : '0) +
          credit_blocks_t'(grad_back);
      for (int p = 0; p < NumPorts; p++) begin
        credit.row[p] <= (decide && arrive_skip && decided.pipe == 1'(p) ?
            credit_blocks_t'(decided.need.row) : '0) + credit_blocks_t'(row_back[p]);
      end
    end
  end

  // every sent header is decided with its space free in the optimizer
  logic room;

  assign room = used_tickets_q < NumTickets &&
      used_grad_q + 32'(decided.need.grad) <= GradBlocks &&
      used_row_q[decided.pipe] + 32'(decided.need.row) <= RowBlocks;

  // Tickets and blocks are each in exactly one place: free in the unit, sent, in use in the
  // optimizer or on their way back. A take is still counted free while it sits in the take register.
  int unsigned sent_tickets;
  int unsigned sent_grad;
  int unsigned sent_row[NumPorts];

  always_comb begin
    sent_tickets = 32'(sent_count_q);
    sent_grad = 0;
    sent_row[0] = 0;
    sent_row[1] = 0;
    for (int i = 0; i < Depth; i++) begin
      if (32'(i) < 32'(sent_count_q)) begin
        sent_grad = sent_grad + 32'(sent_q[i].need.grad);
        sent_row[sent_q[i].pipe] = sent_row[sent_q[i].pipe] + 32'(sent_q[i].need.row);
      end
    end
  end

  tickets_kept :
  assert property (@(posedge clk) !rst_n ||
    32'(u_dut.tickets_q) + sent_tickets + used_tickets_q + back_tickets == NumTickets);
  grad_kept :
  assert property (@(posedge clk) !rst_n ||
    32'(u_dut.grad_q) + sent_grad + used_grad_q + back_grad == GradBlocks);
  row_kept :
  assert property (@(posedge clk) !rst_n ||
    32'(u_dut.row_q[0]) + sent_row[0] + used_row_q[0] + back_row[0] == RowBlocks &&
    32'(u_dut.row_q[1]) + sent_row[1] + used_row_q[1] + back_row[1] == RowBlocks);
  used_bound :
  assert property (@(posedge clk) !rst_n || used_tickets_q <= NumTickets &&
    used_grad_q <= GradBlocks && used_row_q[0] <= RowBlocks && used_row_q[1] <= RowBlocks);
  back_range :
  assert property (@(posedge clk) !rst_n || credit_valid || credit == '0);

  for (genvar q = 0; q < Queues; q++) begin : g_fit
    fit_true :
    assert property (@(posedge clk) !rst_n || !u_dut.fit[q] || !taken_valid_q && !moved_q[q] &&
      u_dut.tickets_q != '0 && 32'(u_dut.grad_q) >= 32'(need_q[q].grad) &&
      32'(u_dut.row_q[pipe_q[q]]) >= 32'(need_q[q].row));
  end

  take_match :
  assert property (@(posedge clk) !rst_n || u_dut.take_q == taken_valid_q);
  sent_bound :
  assert property (@(posedge clk) !rst_n || 32'(sent_count_q) + used_tickets_q <= NumTickets);

  // Segments in the optimizer per queue, from the take to the done. mrb_optim keeps at most four
  // skipped headers whose done is still to come, and every other segment holds a ticket.
  int unsigned segments_q[Queues];
  int unsigned segments_total;
  int unsigned idle_count;
  logic [Queues-1:0] idle;

  always_comb begin
    segments_total = 0;
    idle_count = 0;
    for (int q = 0; q < Queues; q++) begin
      idle[q] = segments_q[q] == 0;
      segments_total = segments_total + segments_q[q];
      idle_count = idle_count + 32'(idle[q]);
    end
  end

  always_comb begin
    if (reset_done_q) begin
      if (done_valid) assume (32'(done_queue) < Queues && segments_q[done_queue] != 0);
      if (take_valid) assume (segments_total < NumTickets + SkipDepth);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < Queues; q++) segments_q[q] <= 0;
    end else begin
      for (int q = 0; q < Queues; q++) begin
        segments_q[q] <= segments_q[q] + 32'(take_valid && take_queue == queue_t'(q)) -
            32'(done_valid && done_queue == queue_t'(q));
      end
    end
  end

  // free space in the unit's terms, a take in the take register counted free
  int unsigned spare_tickets;
  int unsigned spare_grad;
  int unsigned spare_row[NumPorts];

  assign spare_tickets = NumTickets - sent_tickets - used_tickets_q - back_tickets;
  assign spare_grad = GradBlocks - sent_grad - used_grad_q - back_grad;
  assign spare_row[0] = RowBlocks - sent_row[0] - used_row_q[0] - back_row[0];
  assign spare_row[1] = RowBlocks - sent_row[1] - used_row_q[1] - back_row[1];

  for (genvar q = 0; q < Queues; q++) begin : g_segments
    segments_match :
    assert property (@(posedge clk) !rst_n || 32'(u_dut.segments_q[q]) == segments_q[q]);
  end

  // properties
  credit_room :
  assert property (@(posedge clk) !rst_n || !decide || arrive_skip || room);

  // a queue with segments in the optimizer leaves a row for each idle queue and, while there is
  // one, the reserve in both rings
  take_reserve :
  assert property (@(posedge clk) !rst_n || !take_valid || idle[take_queue] ||
    spare_tickets > idle_count && (idle_count == 0 ||
    spare_grad >= 32'(taken.need.grad) + ReserveGrad &&
    spare_row[taken.pipe] >= 32'(taken.need.row) + ReserveRow));

endmodule

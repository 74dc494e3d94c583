module mrb_optim
  import mrb_pkg::*;
  import mrb_fp_pkg::*;
  import mrb_optim_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbTrainCfg
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         bag_valid,
    input  bag_ctx_t                     bag,
    input  logic                         grad_valid,
    input  grad_vec_t                    grad,
    output logic                         grad_ready,
    input  logic                         grad_beat_valid,
    input  acc_beat_t                    grad_beat,
    output logic                         grad_beat_ready,
    output logic                         lock_valid,
    output opt_lock_cmd_t                lock,
    input  logic                         lock_ready,
    input  logic                         lock_ack_valid,
    input  opt_lock_ack_t                lock_ack,
    output logic          [NumPorts-1:0] read_valid,
    output opt_read_t     [NumPorts-1:0] read,
    input  logic          [NumPorts-1:0] read_ready,
    input  logic          [NumPorts-1:0] beat_valid,
    input  opt_beat_t     [NumPorts-1:0] beat,
    output logic          [NumPorts-1:0] row_run_valid,
    output write_run_t    [NumPorts-1:0] row_run,
    input  logic          [NumPorts-1:0] row_run_ready,
    output logic          [NumPorts-1:0] row_beat_valid,
    output write_beat_t   [NumPorts-1:0] row_beat,
    input  logic          [NumPorts-1:0] row_beat_ready,
    input  logic          [NumPorts-1:0] row_done_valid,
    input  write_done_t   [NumPorts-1:0] row_done,
    output logic          [NumPorts-1:0] state_run_valid,
    output write_run_t    [NumPorts-1:0] state_run,
    input  logic          [NumPorts-1:0] state_run_ready,
    output logic          [NumPorts-1:0] state_beat_valid,
    output write_beat_t   [NumPorts-1:0] state_beat,
    input  logic          [NumPorts-1:0] state_beat_ready,
    input  logic          [NumPorts-1:0] state_done_valid,
    input  write_done_t   [NumPorts-1:0] state_done,
    output logic                         grad_done_valid,
    output grad_done_t                   grad_done,
    output logic                         count_release_valid,
    output count_idx_t                   count_release_idx,
    output logic                         credit_valid,
    output opt_credit_t                  credit
);

  localparam int unsigned NumTickets = Cfg.optim_rows;
  localparam int unsigned TicketCountWidth = $clog2(NumTickets + 1);
  localparam int unsigned GradBlocks = opt_grad_ring_blocks(Cfg.optim_beats);
  localparam int unsigned GradBlockWidth = $clog2(GradBlocks);
  localparam int unsigned GradCountWidth = $clog2(GradBlocks + 1);
  localparam int unsigned RowBlocks = opt_row_ring_blocks(Cfg.optim_beats);
  localparam int unsigned RowCountWidth = $clog2(RowBlocks + 1);
  localparam int unsigned TableSlotWidth = $clog2(OptMaxRowBlocks);
  localparam int unsigned OffsetWidth = $clog2(OptBlockBeats);
  localparam int unsigned OutCountWidth = $clog2(2 * MaxRowBeats + 1);
  localparam int unsigned SkipQueueDepth = 4;
  localparam int unsigned ScaleBanks = 2;
  localparam int unsigned LaneCountWidth = $clog2(ScaleBanks * FpAddStages + 1);

  typedef logic [TicketCountWidth-1:0] ticket_count_t;
  typedef logic [NumTickets-1:0] ticket_mask_t;
  typedef logic [GradBlockWidth-1:0] grad_block_t;
  typedef logic [GradCountWidth-1:0] grad_count_t;
  typedef logic [RowCountWidth-1:0] row_count_t;
  typedef logic [$clog2(SkipQueueDepth+1)-1:0] skip_count_t;
  typedef logic [LaneCountWidth-1:0] lane_count_t;

  typedef struct packed {
    fp32_t rate;
    fp32_t epsilon;
  } rates_t;

  // Tickets come from a free list and go back as each row finishes, in any order. Ring
  // space is reserved in blocks when a header is taken, and the blocks themselves are taken
  // as the gradient beats arrive and as the port reads the row, and freed as the engine
  // reads them.
  opt_ticket_t alloc_ticket;
  ticket_count_t free_tickets;
  logic ticket_return;
  opt_ticket_t return_ticket;
  grad_count_t grad_used_q;
  grad_count_t grad_pending_q;
  grad_count_t grad_free_count;
  row_count_t [NumPorts-1:0] row_used_q;
  row_count_t [NumPorts-1:0] row_pending_q;
  row_count_t [NumPorts-1:0] row_free_count;
  logic grad_block_take;
  grad_block_t grad_take_block;
  grad_block_t grad_block_q;
  grad_block_t beat_block;
  logic grad_free_valid;
  grad_block_t grad_free_block;
  logic [NumPorts-1:0] row_take_valid;
  logic [NumPorts-1:0] row_free_valid;

  ticket_mask_t busy_q;
  ticket_mask_t pipe_q;
  ticket_mask_t adagrad_q;
  ticket_mask_t locked_q;
  ticket_mask_t row_in_q;
  ticket_mask_t state_in_q;
  ticket_mask_t grad_in_q;
  ticket_mask_t mean_in_q;
  ticket_mask_t read_error_q;
  ticket_mask_t picked_q;
  ticket_mask_t row_written_q;
  ticket_mask_t state_written_q;
  ticket_mask_t write_error_q;
  ticket_mask_t release_sent_q;
  ticket_mask_t finished_q;
  ticket_mask_t consumed_q;
  fp32_t state_word_q[NumTickets];
  fp32_t mean_q[NumTickets];

  // intake: headers with their slot context, then their gradient beats
  // verilator lint_off UNUSEDSIGNAL
  // the skip flag is decided in the intake
  optim_ctx_t slot_ctx;
  // verilator lint_on UNUSEDSIGNAL
  logic header_pipe_q;
  opt_need_t need;
  beat_count_t row_beats;
  logic ring_room;
  logic intake_alloc;
  logic header_claim;
  logic skip_take;
  lane_count_t free_lanes;
  skip_count_t skip_count;
  logic grad_beat_take;
  logic beat_skip;
  opt_skip_t beat_skip_info;
  opt_ticket_t beat_ticket;
  logic beat_adagrad;
  dim_t beat_dim;
  group_idx_t beat_group_q;
  lane_mask_t beat_lanes;

  assign row_beats = row_data_beats(slot_ctx.fmt, slot_ctx.dim);
  assign ring_room = free_tickets != '0 &&
      grad_used_q + grad_count_t'(need.grad) <= grad_count_t'(GradBlocks) &&
      row_used_q[header_pipe_q] + row_count_t'(need.row) <= row_count_t'(RowBlocks);

  mrb_optim_intake #(
      .SkipQueueDepth(SkipQueueDepth)
  ) u_intake (
      .clk            (clk),
      .rst_n          (rst_n),
      .bag_valid      (bag_valid),
      .bag            (bag),
      .grad_valid     (grad_valid),
      .grad           (grad),
      .grad_ready     (grad_ready),
      .slot_ctx       (slot_ctx),
      .header_pipe    (header_pipe_q),
      .need           (need),
      .space_room     (ring_room),
      .free_lanes     (free_lanes),
      .skip_count     (skip_count),
      .alloc_ticket   (alloc_ticket),
      .alloc_valid    (intake_alloc),
      .header_claim   (header_claim),
      .skip_take      (skip_take),
      .grad_beat_valid(grad_beat_valid),
      .grad_beat_last (grad_beat.last),
      .grad_beat_ready(grad_beat_ready),
      .beat_take      (grad_beat_take),
      .beat_skip      (beat_skip),
      .beat_skip_info (beat_skip_info),
      .beat_ticket    (beat_ticket),
      .beat_adagrad   (beat_adagrad),
      .beat_dim       (beat_dim),
      .beat_group     (beat_group_q),
      .beat_lanes     (beat_lanes)
  );

  mrb_optim_free #(
      .Count(NumTickets)
  ) u_tickets (
      .clk       (clk),
      .rst_n     (rst_n),
      .take      (intake_alloc),
      .take_index(alloc_ticket),
      .give      (ticket_return),
      .give_index(return_ticket),
      .free      (free_tickets)
  );

  // gradient buffer, a block taken at the first beat of every four
  logic grad_table_read;
  logic [$clog2(NumTickets)+TableSlotWidth-1:0] grad_table_addr;
  grad_block_t grad_table_rdata;
  logic grad_read_enable;
  logic [GradBlockWidth+OffsetWidth-1:0] grad_read_addr;
  data_t grad_rdata;

  assign grad_block_take = grad_beat_take && !beat_skip && beat_group_q[OffsetWidth-1:0] == '0;
  assign beat_block = grad_block_take ? grad_take_block : grad_block_q;

  mrb_optim_free #(
      .Count(GradBlocks)
  ) u_grad_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .take      (grad_block_take),
      .take_index(grad_take_block),
      .give      (grad_free_valid),
      .give_index(grad_free_block),
      .free      (grad_free_count)
  );

  mrb_ram_1r1w #(
      .Width(GradBlockWidth),
      .Depth(NumTickets * OptMaxRowBlocks)
  ) u_grad_table (
      .clk         (clk),
      .read_enable (grad_table_read),
      .read_addr   (grad_table_addr),
      .rdata       (grad_table_rdata),
      .write_enable(grad_block_take),
      .write_addr  ({beat_ticket, beat_group_q[GroupIdxWidth-1:OffsetWidth]}),
      .wdata       (grad_take_block)
  );

  mrb_ram_1r1w #(
      .Width(DataWidth),
      .Depth(GradBlocks * OptBlockBeats)
  ) u_grads (
      .clk         (clk),
      .read_enable (grad_read_enable),
      .read_addr   (grad_read_addr),
      .rdata       (grad_rdata),
      .write_enable(grad_beat_take && !beat_skip),
      .write_addr  ({beat_block, beat_group_q[OffsetWidth-1:0]}),
      .wdata       (grad_beat.data)
  );

  // per-ticket context, one copy per reader
  rates_t rates_rdata;
  logic pick_fire;
  opt_ticket_t pick_ticket;
  logic release_pick;
  opt_ticket_t release_ticket;

  mrb_ram_1r1w #(
      .Width($bits(rates_t)),
      .Depth(NumTickets)
  ) u_rates (
      .clk         (clk),
      .read_enable (pick_fire),
      .read_addr   (pick_ticket),
      .rdata       (rates_rdata),
      .write_enable(intake_alloc),
      .write_addr  (alloc_ticket),
      .wdata       ({slot_ctx.learning_rate, slot_ctx.epsilon})
  );

  // sum of squares and the update factor
  logic [ScaleBanks-1:0] mean_valid;
  opt_ticket_t [ScaleBanks-1:0] mean_ticket;
  fp32_t [ScaleBanks-1:0] mean;
  logic step_valid_q;
  opt_ticket_t step_ticket_q;
  logic step_adagrad_q;
  fp32_t step_state_q;
  fp32_t step_mean_q;
  logic factor_valid;
  opt_ticket_t factor_ticket;
  fp32_t factor;
  fp32_t new_state;

  mrb_optim_scale u_scale (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_valid   (grad_beat_take && !beat_skip && beat_adagrad),
      .beat_ticket  (beat_ticket),
      .beat_data    (grad_beat.data),
      .beat_lanes   (beat_lanes),
      .beat_first   (beat_group_q == '0),
      .beat_dim     (beat_dim),
      .free_lanes   (free_lanes),
      .mean_valid   (mean_valid),
      .mean_ticket  (mean_ticket),
      .mean         (mean),
      .step_valid   (step_valid_q),
      .step_ticket  (step_ticket_q),
      .step_adagrad (step_adagrad_q),
      .step_state   (step_state_q),
      .step_mean    (step_mean_q),
      .step_rate    (rates_rdata.rate),
      .step_epsilon (rates_rdata.epsilon),
      .factor_valid (factor_valid),
      .factor_ticket(factor_ticket),
      .factor       (factor),
      .new_state    (new_state)
  );

  // ports and the elementwise engine
  logic [NumPorts-1:0] port_alloc;
  logic [NumPorts-1:0] read_push;
  logic [NumPorts-1:0] row_in_valid;
  opt_ticket_t [NumPorts-1:0] row_in_ticket;
  logic [NumPorts-1:0] row_in_error;
  logic [NumPorts-1:0] state_in_valid;
  opt_ticket_t [NumPorts-1:0] state_in_ticket;
  fp32_t [NumPorts-1:0] state_in_word;
  logic [NumPorts-1:0] state_in_error;
  logic [NumPorts-1:0] row_read_enable;
  opt_ticket_t row_read_ticket;
  beat_idx_t row_read_beat;
  logic row_read_free;
  data_t [NumPorts-1:0] row_rdata;
  logic [NumPorts-1:0][OutCountWidth-1:0] out_room;
  logic [NumPorts-1:0] out_reserve_valid;
  beat_count_t out_reserve_beats;
  logic [NumPorts-1:0] out_push_valid;
  write_beat_t out_push;
  logic [NumPorts-1:0] job_push_valid;
  opt_ticket_t job_ticket;
  fp32_t job_state;
  logic consumed_valid;
  opt_ticket_t consumed_ticket;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign port_alloc[p] = intake_alloc && header_pipe_q == 1'(p);
    assign read_push[p] = lock_ack_valid && lock_ack.op == LockOpLock &&
        pipe_q[lock_ack.ticket] == 1'(p);

    mrb_optim_port #(
        .Cfg(Cfg)
    ) u_port (
        .clk              (clk),
        .rst_n            (rst_n),
        .alloc_valid      (port_alloc[p]),
        .alloc_ticket     (alloc_ticket),
        .alloc_row_addr   (slot_ctx.row_addr),
        .alloc_state_addr (slot_ctx.state_addr),
        .alloc_row_beats  (row_beats),
        .alloc_adagrad    (slot_ctx.optimizer == OptAdagrad),
        .read_push        (read_push[p]),
        .read_ticket      (lock_ack.ticket),
        .read_valid       (read_valid[p]),
        .read             (read[p]),
        .read_ready       (read_ready[p]),
        .beat_valid       (beat_valid[p]),
        .beat             (beat[p]),
        .row_in_valid     (row_in_valid[p]),
        .row_in_ticket    (row_in_ticket[p]),
        .row_in_error     (row_in_error[p]),
        .state_in_valid   (state_in_valid[p]),
        .state_in_ticket  (state_in_ticket[p]),
        .state_in_word    (state_in_word[p]),
        .state_in_error   (state_in_error[p]),
        .block_take       (row_take_valid[p]),
        .block_free       (row_free_valid[p]),
        .free_blocks      (row_free_count[p]),
        .row_read_enable  (row_read_enable[p]),
        .row_read_ticket  (row_read_ticket),
        .row_read_beat    (row_read_beat),
        .row_read_free    (row_read_free),
        .row_rdata        (row_rdata[p]),
        .out_room         (out_room[p]),
        .out_reserve_valid(out_reserve_valid[p]),
        .out_reserve_beats(out_reserve_beats),
        .out_push_valid   (out_push_valid[p]),
        .out_push         (out_push),
        .job_push_valid   (job_push_valid[p]),
        .job_ticket       (job_ticket),
        .job_state        (job_state),
        .row_run_valid    (row_run_valid[p]),
        .row_run          (row_run[p]),
        .row_run_ready    (row_run_ready[p]),
        .row_beat_valid   (row_beat_valid[p]),
        .row_beat         (row_beat[p]),
        .row_beat_ready   (row_beat_ready[p]),
        .state_run_valid  (state_run_valid[p]),
        .state_run        (state_run[p]),
        .state_run_ready  (state_run_ready[p]),
        .state_beat_valid (state_beat_valid[p]),
        .state_beat       (state_beat[p]),
        .state_beat_ready (state_beat_ready[p])
    );
  end

  // rows with a read error go through the engine unwritten, to free their blocks
  mrb_optim_engine #(
      .Cfg(Cfg)
  ) u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (intake_alloc),
      .alloc_ticket     (alloc_ticket),
      .alloc_pipe       (header_pipe_q),
      .alloc_fmt        (slot_ctx.fmt),
      .alloc_dim        (slot_ctx.dim),
      .alloc_seed       (slot_ctx.seed),
      .alloc_row        (slot_ctx.row),
      .discard          (read_error_q),
      .factor_valid     (factor_valid),
      .factor_ticket    (factor_ticket),
      .factor           (factor),
      .new_state        (new_state),
      .grad_table_read  (grad_table_read),
      .grad_table_addr  (grad_table_addr),
      .grad_table_rdata (grad_table_rdata),
      .grad_read_enable (grad_read_enable),
      .grad_read_addr   (grad_read_addr),
      .grad_rdata       (grad_rdata),
      .grad_free_valid  (grad_free_valid),
      .grad_free_block  (grad_free_block),
      .row_read_enable  (row_read_enable),
      .row_read_ticket  (row_read_ticket),
      .row_read_beat    (row_read_beat),
      .row_read_free    (row_read_free),
      .row_rdata        (row_rdata),
      .out_room         (out_room),
      .out_reserve_valid(out_reserve_valid),
      .out_reserve_beats(out_reserve_beats),
      .out_push_valid   (out_push_valid),
      .out_push         (out_push),
      .job_push_valid   (job_push_valid),
      .job_ticket       (job_ticket),
      .job_state        (job_state),
      .consumed_valid   (consumed_valid),
      .consumed_ticket  (consumed_ticket)
  );

  // a row is computed once it is locked and its row, state and gradient are in
  ticket_mask_t compute_ready;
  ticket_mask_t release_ready;

  assign compute_ready = busy_q & locked_q & row_in_q & state_in_q & grad_in_q & mean_in_q &
      ~picked_q;
  assign pick_fire = compute_ready != '0;

  // tickets are not in age order, so the pick goes round robin to starve no row
  mrb_rr_arb #(
      .Width(NumTickets)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (compute_ready),
      .advance    (1'b1),
      .grant      (),
      .grant_index(pick_ticket),
      .grant_valid()
  );

  // one lock per row at a time, releases once both writes are done
  opt_report_t alloc_report;
  logic finished_valid;
  opt_ticket_t finished_ticket;

  assign release_ready = busy_q & row_written_q & state_written_q & ~release_sent_q;

  mrb_optim_lock #(
      .Cfg(Cfg)
  ) u_lock (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (intake_alloc),
      .alloc_ticket  (alloc_ticket),
      .alloc_key     ('{table_id: slot_ctx.table_id, row: slot_ctx.row}),
      .release_ready (release_ready),
      .release_pick  (release_pick),
      .release_ticket(release_ticket),
      .lock_valid    (lock_valid),
      .lock          (lock),
      .lock_ready    (lock_ready)
  );

  // completions: rows after their release, skipped bags after their beats
  assign alloc_report = '{
          queue_id: slot_ctx.queue_id,
          job: slot_ctx.job,
          bag: slot_ctx.bag,
          count_idx: slot_ctx.count_idx
      };

  mrb_optim_report #(
      .Cfg           (Cfg),
      .SkipQueueDepth(SkipQueueDepth)
  ) u_report (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_valid        (intake_alloc),
      .alloc_ticket       (alloc_ticket),
      .alloc_report       (alloc_report),
      .release_valid      (lock_ack_valid && lock_ack.op == LockOpRelease),
      .release_ticket     (lock_ack.ticket),
      .skip_valid         (grad_beat_take && beat_skip && grad_beat.last),
      .skip               (beat_skip_info),
      .skip_count         (skip_count),
      .error_mask         (read_error_q | write_error_q),
      .finished_valid     (finished_valid),
      .finished_ticket    (finished_ticket),
      .grad_done_valid    (grad_done_valid),
      .grad_done          (grad_done),
      .count_release_valid(count_release_valid),
      .count_release_idx  (count_release_idx)
  );

  // a ticket goes back once its row has reported and the engine has read its blocks
  ticket_mask_t return_ready;

  assign return_ready = busy_q & finished_q & consumed_q;

  mrb_rr_arb #(
      .Width(NumTickets)
  ) u_return (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (return_ready),
      .advance    (1'b1),
      .grant      (),
      .grant_index(return_ticket),
      .grant_valid(ticket_return)
  );

  // ticket state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumed_q      <= '0;
      grad_used_q     <= '0;
      grad_pending_q  <= '0;
      grad_block_q    <= '0;
      row_used_q      <= '0;
      row_pending_q   <= '0;
      busy_q          <= '0;
      pipe_q          <= '0;
      adagrad_q       <= '0;
      locked_q        <= '0;
      row_in_q        <= '0;
      state_in_q      <= '0;
      grad_in_q       <= '0;
      mean_in_q       <= '0;
      read_error_q    <= '0;
      picked_q        <= '0;
      row_written_q   <= '0;
      state_written_q <= '0;
      write_error_q   <= '0;
      release_sent_q  <= '0;
      finished_q      <= '0;
      step_valid_q    <= 1'b0;
      step_ticket_q   <= '0;
      step_adagrad_q  <= 1'b0;
      step_state_q    <= '0;
      step_mean_q     <= '0;
      for (int t = 0; t < NumTickets; t++) begin
        state_word_q[t] <= '0;
        mean_q[t]       <= '0;
      end
    end else begin
      // allocation
      if (intake_alloc) begin
        busy_q[alloc_ticket]          <= 1'b1;
        pipe_q[alloc_ticket]          <= header_pipe_q;
        adagrad_q[alloc_ticket]       <= slot_ctx.optimizer == OptAdagrad;
        locked_q[alloc_ticket]        <= 1'b0;
        row_in_q[alloc_ticket]        <= 1'b0;
        state_in_q[alloc_ticket]      <= slot_ctx.optimizer != OptAdagrad;
        grad_in_q[alloc_ticket]       <= 1'b0;
        mean_in_q[alloc_ticket]       <= slot_ctx.optimizer != OptAdagrad;
        read_error_q[alloc_ticket]    <= 1'b0;
        picked_q[alloc_ticket]        <= 1'b0;
        row_written_q[alloc_ticket]   <= 1'b0;
        state_written_q[alloc_ticket] <= 1'b0;
        write_error_q[alloc_ticket]   <= 1'b0;
        release_sent_q[alloc_ticket]  <= 1'b0;
        finished_q[alloc_ticket]      <= 1'b0;
        consumed_q[alloc_ticket]      <= 1'b0;
      end

      // ring blocks reserved, then taken, then freed
      if (grad_block_take) grad_block_q <= grad_take_block;
      grad_used_q <= grad_used_q + (intake_alloc ? grad_count_t'(need.grad) : '0) -
          grad_count_t'(grad_free_valid);
      grad_pending_q <= grad_pending_q + (intake_alloc ? grad_count_t'(need.grad) : '0) -
          grad_count_t'(grad_block_take);
      for (int p = 0; p < NumPorts; p++) begin
        row_used_q[p] <= row_used_q[p] +
            (port_alloc[p] ? row_count_t'(need.row) : '0) - row_count_t'(row_free_valid[p]);
        row_pending_q[p] <= row_pending_q[p] +
            (port_alloc[p] ? row_count_t'(need.row) : '0) - row_count_t'(row_take_valid[p]);
      end

      // progress of each row
      if (grad_beat_take && !beat_skip && grad_beat.last) grad_in_q[beat_ticket] <= 1'b1;
      for (int b = 0; b < ScaleBanks; b++) begin
        if (mean_valid[b]) begin
          mean_in_q[mean_ticket[b]] <= 1'b1;
          mean_q[mean_ticket[b]]    <= mean[b];
        end
      end
      if (lock_ack_valid && lock_ack.op == LockOpLock) locked_q[lock_ack.ticket] <= 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        if (row_in_valid[p]) begin
          row_in_q[row_in_ticket[p]] <= 1'b1;
          if (row_in_error[p]) read_error_q[row_in_ticket[p]] <= 1'b1;
        end
        if (state_in_valid[p]) begin
          state_in_q[state_in_ticket[p]]   <= 1'b1;
          state_word_q[state_in_ticket[p]] <= state_in_word[p];
          if (state_in_error[p]) read_error_q[state_in_ticket[p]] <= 1'b1;
        end
        if (row_done_valid[p]) begin
          row_written_q[opt_ticket_t'(row_done[p].tag)] <= 1'b1;
          if (row_done[p].error) write_error_q[opt_ticket_t'(row_done[p].tag)] <= 1'b1;
        end
        if (state_done_valid[p]) begin
          state_written_q[opt_ticket_t'(state_done[p].tag)] <= 1'b1;
          if (state_done[p].error) write_error_q[opt_ticket_t'(state_done[p].tag)] <= 1'b1;
        end
      end

      // compute, or on a read error go straight to the release while the engine drops the row
      step_valid_q <= pick_fire;
      if (pick_fire) begin
        picked_q[pick_ticket] <= 1'b1;
        step_ticket_q  <= pick_ticket;
        step_adagrad_q <= adagrad_q[pick_ticket];
        step_state_q   <= state_word_q[pick_ticket];
        step_mean_q    <= mean_q[pick_ticket];
        if (read_error_q[pick_ticket]) begin
          row_written_q[pick_ticket]   <= 1'b1;
          state_written_q[pick_ticket] <= 1'b1;
        end else if (!adagrad_q[pick_ticket]) begin
          state_written_q[pick_ticket] <= 1'b1;
        end
      end

      // release and return
      if (consumed_valid) consumed_q[consumed_ticket] <= 1'b1;
      if (release_pick) release_sent_q[release_ticket] <= 1'b1;
      if (finished_valid) finished_q[finished_ticket] <= 1'b1;
      if (ticket_return) busy_q[return_ticket] <= 1'b0;
    end
  end

  // Space goes back to mrb_out as it is freed here: a skipped header's at once, a block when
  // the engine has read it, and a ticket at its return. mrb_out sends a header only against
  // this credit, so a header is never refused for space held behind a lock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_valid <= 1'b0;
      credit       <= '0;
    end else begin
      credit_valid   <= skip_take || grad_free_valid || row_free_valid != '0 || ticket_return;
      credit.tickets <= 2'(skip_take) + 2'(ticket_return);
      credit.grad    <= (skip_take ? credit_blocks_t'(need.grad) : '0) +
          credit_blocks_t'(grad_free_valid);
      for (int p = 0; p < NumPorts; p++) begin
        credit.row[p] <= (skip_take && header_pipe_q == 1'(p) ? credit_blocks_t'(need.row) : '0) +
            credit_blocks_t'(row_free_valid[p]);
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (NumTickets == 1 << $clog2(NumTickets) && NumTickets <= MaxOptimRows)
    else $fatal(1, "mrb_optim: ticket count");
    assert (GradBlocks == 1 << GradBlockWidth && RowBlocks == 1 << $clog2(RowBlocks))
    else $fatal(1, "mrb_optim: ring blocks must be powers of two");
  end

  // reserved blocks are either taken or still in the free lists
  mrb_optim_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      grad_used_q <= grad_count_t'(GradBlocks) &&
      row_used_q[0] <= row_count_t'(RowBlocks) && row_used_q[1] <= row_count_t'(RowBlocks));
  mrb_optim_grad_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      grad_pending_q <= grad_free_count &&
      32'(grad_used_q) == 32'(grad_pending_q) + GradBlocks - 32'(grad_free_count));
  for (genvar p = 0; p < NumPorts; p++) begin : g_row_blocks
    mrb_optim_row_blocks :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_pending_q[p] <= row_free_count[p] &&
        32'(row_used_q[p]) == 32'(row_pending_q[p]) + RowBlocks - 32'(row_free_count[p]));
  end
  mrb_optim_credit_room :
  assert property (@(posedge clk) disable iff (!rst_n) header_claim |-> ring_room);
  mrb_optim_ack_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_ack_valid |-> busy_q[lock_ack.ticket] &&
      (lock_ack.op == LockOpLock ? !locked_q[lock_ack.ticket] : release_sent_q[lock_ack.ticket]));
  mrb_optim_consumed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      consumed_valid |-> busy_q[consumed_ticket] && picked_q[consumed_ticket] &&
      !consumed_q[consumed_ticket]);
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_check
    mrb_optim_done_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_done_valid[p] |-> busy_q[opt_ticket_t'(row_done[p].tag)]);
    mrb_optim_read_beat_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[p] |-> busy_q[opt_ticket_t'(beat[p].tag)] && locked_q[opt_ticket_t'(beat[p].tag)]);
  end
`endif

endmodule

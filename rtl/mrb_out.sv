module mrb_out
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter bit Train = 1'b0,
    parameter type stream_req_t = mrb_pkg::stream_req_t,
    parameter type stream_rsp_t = mrb_pkg::stream_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic bag_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the version, job and fetch fields of a bag concern other units
    input bag_ctx_t bag,
    // verilator lint_on UNUSEDSIGNAL
    input logic job_end_valid,
    input job_end_t job_end,
    output logic job_end_ready,
    output logic [MaxQueues-1:0] job_end_room,
    input logic [NumPorts-1:0] done_valid,
    input bag_done_t [NumPorts-1:0] done,
    output logic [NumPorts-1:0] drain_valid,
    output slot_t [NumPorts-1:0] drain_slot,
    input logic [NumPorts-1:0] drain_ready,
    input logic [NumPorts-1:0] acc_valid,
    input acc_beat_t [NumPorts-1:0] acc,
    output logic [NumPorts-1:0] acc_ready,
    output stream_req_t stream_req,
    input stream_rsp_t stream_rsp,
    output logic [NumPorts-1:0] slot_free_valid,
    output slot_free_t [NumPorts-1:0] slot_free,
    output logic [NumPorts-1:0] count_release_valid,
    output count_idx_t [NumPorts-1:0] count_release_idx,
    output logic job_done_valid,
    output job_done_t job_done,
    output logic stream_beat_event,
    input queue_cfg_t [MaxQueues-1:0] queue_cfg,
    output logic [NumPorts-1:0] vec_run_valid,
    output write_run_t [NumPorts-1:0] vec_run,
    input logic [NumPorts-1:0] vec_run_ready,
    output logic [NumPorts-1:0] vec_beat_valid,
    output write_beat_t [NumPorts-1:0] vec_beat,
    input logic [NumPorts-1:0] vec_beat_ready,
    input logic [NumPorts-1:0] vec_done_valid,
    input write_done_t [NumPorts-1:0] vec_done,
    output logic [NumPorts-1:0] rec_run_valid,
    output write_run_t [NumPorts-1:0] rec_run,
    input logic [NumPorts-1:0] rec_run_ready,
    output logic [NumPorts-1:0] rec_beat_valid,
    output write_beat_t [NumPorts-1:0] rec_beat,
    input logic [NumPorts-1:0] rec_beat_ready,
    input logic [NumPorts-1:0] rec_done_valid,
    input write_done_t [NumPorts-1:0] rec_done,
    output logic grad_valid,
    output grad_vec_t grad,
    input logic grad_ready,
    output logic grad_beat_valid,
    output acc_beat_t grad_beat,
    input logic grad_beat_ready,
    input logic grad_done_valid,
    input grad_done_t grad_done,
    input logic credit_valid,
    input opt_credit_t credit
);

  localparam int unsigned Queues = Cfg.num_queues;
  localparam int unsigned Entries = NumPorts * MaxSlotsPerPipe;
  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned QueueCountWidth = $clog2(Entries + 1);
  localparam int unsigned OrderDepth = 6;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [SeqWidth:0] rows_t;
  typedef logic [QueueCountWidth-1:0] queue_count_t;

  // one packet chosen for the stream: a vector or a completion record
  typedef struct packed {
    logic        record;
    logic        grad;
    logic        job;
    logic        pipe;
    slot_t       slot;
    queue_t      queue_id;
    bag_idx_t    bag;
    logic        error;
    out_fmt_e    out_fmt;
    dim_t        dim;
    count_idx_t  count_idx;
    logic        mean;
    fp32_t       scale;
    cpl_record_t cpl;
  } packet_t;

  // what the select needs of a queue's oldest bag, kept per queue
  typedef struct packed {
    logic grad;
    logic job;
    logic mean;
  } head_flags_t;

  // bag context per pipe and slot
  bag_idx_t                      entry_bag_q       [Entries];
  pool_mode_e                    entry_mode_q      [Entries];
  out_fmt_e                      entry_fmt_q       [Entries];
  dim_t                          entry_dim_q       [Entries];
  count_idx_t                    entry_count_q     [Entries];
  entry_t                        entry_next_q      [Entries];
  rows_t                         entry_rows_q      [Entries];
  fp32_t                         entry_scale_q     [Entries];
  logic         [   Entries-1:0] entry_done_q;
  logic         [   Entries-1:0] entry_error_q;
  logic         [   Entries-1:0] entry_scaled_q;
  logic         [   Entries-1:0] entry_grad_q;
  head_flags_t                   entry_next_flags_q[Entries];

  // per-queue lists in dispatch order, and the job being output
  entry_t                        head_q            [ Queues];
  head_flags_t                   head_flags_q      [ Queues];
  entry_t                        tail_q            [ Queues];
  queue_count_t                  length_q          [ Queues];
  logic         [    Queues-1:0] job_end_held_q;
  job_end_t                      job_end_q         [ Queues];
  bag_count_t                    job_sent_q        [ Queues];
  logic         [    Queues-1:0] job_error_q;
  logic         [          31:0] job_first_bad_q   [ Queues];
  logic         [    Queues-1:0] record_stream;

  // selection
  logic         [    Queues-1:0] record_ready;
  logic         [    Queues-1:0] vector_ready;
  logic         [    Queues-1:0] queue_request;
  queue_t                        select_queue;
  logic                          select_valid;
  logic                          select;
  entry_t                        select_entry;
  packet_t                       select_packet;
  logic                          packet_ready;
  logic                          packet_valid;
  packet_t                       packet;
  logic                          packet_pop;
  logic                          order_push;
  logic                          order_ready;
  logic                          order_valid;
  packet_t                       order;
  logic                          order_pop;
  entry_t                        bag_entry;
  head_flags_t                   bag_flags;
  logic         [    Queues-1:0] list_push;
  logic         [    Queues-1:0] list_pop;

  // optimizer credit of the gradient bag at each queue's head
  logic         [    Queues-1:0] head_moved;
  logic         [    Queues-1:0] credit_fit;
  logic                          credit_take;

  // memory writes of the training variant
  logic                          stream_done_valid;
  job_done_t                     stream_done;
  addr_t                         target_addr;
  logic         [    Queues-1:0] record_start;
  logic         [    Queues-1:0] record_due;
  logic         [    Queues-1:0] record_finish;
  // verilator lint_off UNUSEDSIGNAL
  // the inference variant leaves the write side of the packer open
  logic                          target_read;
  logic         [EntryWidth-1:0] target_entry;
  logic         [  NumPorts-1:0] written_valid;
  queue_t       [  NumPorts-1:0] written_queue;
  logic         [  NumPorts-1:0] written_job;
  bag_idx_t     [  NumPorts-1:0] written_bag;
  logic         [  NumPorts-1:0] written_error;
  // verilator lint_on UNUSEDSIGNAL

  // reciprocal for MEAN
  logic         [   Entries-1:0] entry_asked_q;
  logic         [   Entries-1:0] recip_want;
  logic         [   Entries-1:0] recip_grant;
  logic                          recip_start;
  entry_t                        recip_pick;
  rows_t                         recip_rows;
  logic                          recip_done;
  entry_t                        recip_entry;
  fp32_t                         recip_value;

  assign bag_entry = {bag.pipe, bag.slot};

  always_comb begin
    bag_flags.grad = Train && bag.grad;
    bag_flags.job  = bag.job[0];
    bag_flags.mean = bag.pool == PoolMean && !bag_flags.grad;
  end

  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      list_push[queue]  = bag_valid && bag.queue_id == queue_t'(queue);
      list_pop[queue]   = select && select_queue == queue_t'(queue) && !select_packet.record;
      head_moved[queue] = list_pop[queue] || (list_push[queue] && length_q[queue] == '0);
    end
  end

  // dispatch, completion and job ends
  always_ff @(posedge clk) begin
    if (bag_valid) begin
      entry_bag_q[bag_entry]   <= bag.bag;
      entry_mode_q[bag_entry]  <= bag.pool;
      entry_fmt_q[bag_entry]   <= bag.out_fmt;
      entry_dim_q[bag_entry]   <= bag.dim;
      entry_count_q[bag_entry] <= bag.count_idx;
      entry_grad_q[bag_entry]  <= bag_flags.grad;
    end
    if (bag_valid && length_q[bag.queue_id] != '0) begin
      entry_next_q[tail_q[bag.queue_id]]       <= bag_entry;
      entry_next_flags_q[tail_q[bag.queue_id]] <= bag_flags;
    end
    for (int pipe = 0; pipe < NumPorts; pipe++) begin
      if (done_valid[pipe]) entry_rows_q[{1'(pipe), done[pipe].slot}] <= done[pipe].rows;
    end
    if (recip_done) entry_scale_q[recip_entry] <= recip_value;
    for (int queue = 0; queue < Queues; queue++) begin
      if (job_end_valid && job_end_ready && job_end.queue_id == queue_t'(queue)) begin
        job_end_q[queue] <= job_end;
      end
    end
  end

  // The fetch unit loads its one job end register only for a queue with room, because an end
  // refused there would hold back the job ends of every other queue.
  always_comb begin
    job_end_room = '0;
    job_end_room[Queues-1:0] = ~job_end_held_q;
  end

  assign job_end_ready = job_end_room[job_end.queue_id];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_done_q   <= '0;
      entry_error_q  <= '0;
      entry_scaled_q <= '0;
      entry_asked_q  <= '0;
      job_end_held_q <= '0;
      job_error_q    <= '0;
      for (int queue = 0; queue < Queues; queue++) begin
        head_q[queue]          <= '0;
        head_flags_q[queue]    <= '0;
        tail_q[queue]          <= '0;
        length_q[queue]        <= '0;
        job_sent_q[queue]      <= '0;
        job_first_bad_q[queue] <= NoBadBag;
      end
    end else begin
      for (int pipe = 0; pipe < NumPorts; pipe++) begin
        if (done_valid[pipe]) begin
          entry_done_q[{1'(pipe), done[pipe].slot}]  <= 1'b1;
          entry_error_q[{1'(pipe), done[pipe].slot}] <= done[pipe].error;
        end
      end
      for (int entry = 0; entry < Entries; entry++) begin
        if (recip_grant[entry]) entry_asked_q[entry] <= 1'b1;
      end
      if (recip_done) entry_scaled_q[recip_entry] <= 1'b1;
      if (job_end_valid && job_end_ready) job_end_held_q[job_end.queue_id] <= 1'b1;

      // list update, a push and a pop may meet on one queue
      for (int queue = 0; queue < Queues; queue++) begin
        if (list_push[queue]) tail_q[queue] <= bag_entry;
        if (list_pop[queue]) begin
          head_q[queue] <= length_q[queue] == queue_count_t'(1) ? bag_entry :
              entry_next_q[head_q[queue]];
          head_flags_q[queue] <= length_q[queue] == queue_count_t'(1) ? bag_flags :
              entry_next_flags_q[head_q[queue]];
        end else if (list_push[queue] && length_q[queue] == '0) begin
          head_q[queue] <= bag_entry;
          head_flags_q[queue] <= bag_flags;
        end
        length_q[queue] <= length_q[queue] + queue_count_t'(list_push[queue]) -
            queue_count_t'(list_pop[queue]);
      end

      if (Train) begin
        for (int queue = 0; queue < Queues; queue++) begin
          if (record_start[queue]) begin
            job_sent_q[queue]      <= '0;
            job_error_q[queue]     <= 1'b0;
            job_first_bad_q[queue] <= NoBadBag;
          end
          if (record_finish[queue]) job_end_held_q[queue] <= 1'b0;
        end
      end

      if (select) begin
        if (select_packet.record) begin
          job_end_held_q[select_queue]  <= 1'b0;
          job_sent_q[select_queue]      <= '0;
          job_error_q[select_queue]     <= 1'b0;
          job_first_bad_q[select_queue] <= NoBadBag;
        end else begin
          entry_done_q[select_entry]   <= 1'b0;
          entry_scaled_q[select_entry] <= 1'b0;
          entry_asked_q[select_entry]  <= 1'b0;
          job_sent_q[select_queue]     <= job_sent_q[select_queue] + 1'b1;
          if (select_packet.error) begin
            job_error_q[select_queue] <= 1'b1;
            if (32'(select_packet.bag) < job_first_bad_q[select_queue]) begin
              job_first_bad_q[select_queue] <= 32'(select_packet.bag);
            end
          end
        end
      end
    end
  end

  // A queue is ready when its record is due or its oldest bag is complete. The head's mode and
  // gradient bit come from registers beside the head pointer, because read through it they
  // put a slot multiplexer ahead of the credit term and the arbiter.
  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      entry_t head_entry;
      head_entry = head_q[queue];
      record_ready[queue] = job_end_held_q[queue] && job_sent_q[queue] == job_end_q[queue].bags &&
          !record_due[queue];
      vector_ready[queue] = !record_ready[queue] && length_q[queue] != '0 &&
          entry_done_q[head_entry] && (!head_flags_q[queue].mean || entry_scaled_q[head_entry]) &&
          (!head_flags_q[queue].grad || credit_fit[queue]);
    end
  end

  // records of the training variant are written to memory, never streamed
  assign record_stream = Train ? '0 : record_ready;
  assign queue_request = record_stream | vector_ready;
  assign select = select_valid && packet_ready;
  assign credit_take = select && !select_packet.record && select_packet.grad;

  mrb_rr_arb #(
      .Width(Queues)
  ) u_queue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (queue_request),
      .advance    (select),
      .grant      (),
      .grant_index(select_queue),
      .grant_valid(select_valid)
  );

  // the output address and job number of a job end are not needed on the stream
  // verilator lint_off UNUSEDSIGNAL
  job_end_t ending;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    logic [31:0] first_bad;
    ending = job_end_q[select_queue];
    select_entry = head_q[select_queue];
    first_bad = ending.first_bad_bag < job_first_bad_q[select_queue] ? ending.first_bad_bag :
        job_first_bad_q[select_queue];
    select_packet = '0;
    select_packet.record = record_stream[select_queue];
    select_packet.grad = head_flags_q[select_queue].grad;
    select_packet.job = head_flags_q[select_queue].job;
    select_packet.queue_id = select_queue;
    select_packet.pipe = select_entry[EntryWidth-1];
    select_packet.slot = slot_t'(select_entry);
    select_packet.bag = entry_bag_q[select_entry];
    select_packet.error = entry_error_q[select_entry];
    select_packet.out_fmt = entry_fmt_q[select_entry];
    select_packet.dim = entry_dim_q[select_entry];
    select_packet.count_idx = entry_count_q[select_entry];
    select_packet.mean = entry_mode_q[select_entry] == PoolMean;
    select_packet.scale = entry_scale_q[select_entry];
    select_packet.cpl.tag = ending.tag;
    select_packet.cpl.error = ending.error != ErrNone ? ending.error :
        job_error_q[select_queue] ? ErrRowRead : ErrNone;
    select_packet.cpl.queue_id = select_queue;
    select_packet.cpl.op = ending.op;
    select_packet.cpl.ring_index = 32'(ending.ring_index);
    select_packet.cpl.first_bad_bag = first_bad;
    select_packet.cpl.bags_done = 32'(ending.bags);
    select_packet.cpl.version = ending.version;
  end

  mrb_fifo #(
      .T    (packet_t),
      .Depth(2)
  ) u_packet_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (select_packet),
      .push_valid(select),
      .push_ready(packet_ready),
      .pop_data  (packet),
      .pop_valid (packet_valid),
      .pop_ready (packet_pop),
      .count     ()
  );

  // drain requests in packet order
  always_comb begin
    drain_valid = '0;
    drain_slot  = '0;
    for (int pipe = 0; pipe < NumPorts; pipe++) drain_slot[pipe] = packet.slot;
    if (packet_valid && !packet.record && order_ready) drain_valid[packet.pipe] = 1'b1;
  end

  assign order_push = packet_valid && order_ready && (packet.record || drain_ready[packet.pipe]);
  assign packet_pop = order_push;

  // orders wait here for their accumulator beats, deep enough to cover the
  // drain latency of the pool at one vector a cycle
  mrb_fifo #(
      .T    (packet_t),
      .Depth(OrderDepth)
  ) u_order_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (packet),
      .push_valid(order_push),
      .push_ready(order_ready),
      .pop_data  (order),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .count     ()
  );

  mrb_out_pack #(
      .Train       (Train),
      .packet_t    (packet_t),
      .stream_req_t(stream_req_t),
      .stream_rsp_t(stream_rsp_t)
  ) u_pack (
      .clk                (clk),
      .rst_n              (rst_n),
      .order_valid        (order_valid),
      .order              (order),
      .order_pop          (order_pop),
      .acc_valid          (acc_valid),
      .acc                (acc),
      .acc_ready          (acc_ready),
      .stream_req         (stream_req),
      .stream_rsp         (stream_rsp),
      .slot_free_valid    (slot_free_valid),
      .slot_free          (slot_free),
      .count_release_valid(count_release_valid),
      .count_release_idx  (count_release_idx),
      .job_done_valid     (stream_done_valid),
      .job_done           (stream_done),
      .stream_beat_event  (stream_beat_event),
      .target_read        (target_read),
      .target_entry       (target_entry),
      .target_addr        (target_addr),
      .vec_run_valid      (vec_run_valid),
      .vec_run            (vec_run),
      .vec_run_ready      (vec_run_ready),
      .vec_beat_valid     (vec_beat_valid),
      .vec_beat           (vec_beat),
      .vec_beat_ready     (vec_beat_ready),
      .vec_done_valid     (vec_done_valid),
      .vec_done           (vec_done),
      .written_valid      (written_valid),
      .written_queue      (written_queue),
      .written_job        (written_job),
      .written_bag        (written_bag),
      .written_error      (written_error),
      .grad_valid         (grad_valid),
      .grad               (grad),
      .grad_ready         (grad_ready),
      .grad_beat_valid    (grad_beat_valid),
      .grad_beat          (grad_beat),
      .grad_beat_ready    (grad_beat_ready)
  );

  if (Train) begin : g_write
    // verilator lint_off UNUSEDSIGNAL
    logic unused_stream_done;
    assign unused_stream_done = ^{stream_done_valid, stream_done};
    // verilator lint_on UNUSEDSIGNAL

    // A gradient bag leaves its queue only against optimizer credit, because its header would
    // otherwise head the drain order while the optimizer's space is held behind a locked row.
    opt_need_t entry_need_q[Entries];
    opt_need_t [Queues-1:0] head_need;
    logic [Queues-1:0] head_pipe;

    always_ff @(posedge clk) begin
      if (bag_valid) begin
        entry_need_q[bag_entry] <= opt_need_of(row_fmt_of_grad(bag.out_fmt), bag.dim);
      end
    end

    always_comb begin
      for (int queue = 0; queue < Queues; queue++) begin
        head_need[queue] = entry_need_q[head_q[queue]];
        head_pipe[queue] = head_q[queue][EntryWidth-1];
      end
    end

    mrb_out_credit #(
        .Cfg   (Cfg),
        .Queues(Queues)
    ) u_credit (
        .clk            (clk),
        .rst_n          (rst_n),
        .head_need      (head_need),
        .head_pipe      (head_pipe),
        .head_moved     (head_moved),
        .take_valid     (credit_take),
        .take_queue     (select_queue),
        .credit_valid   (credit_valid),
        .credit         (credit),
        .grad_done_valid(grad_done_valid),
        .grad_done_queue(grad_done.queue_id),
        .fit            (credit_fit)
    );

    mrb_out_record #(
        .Cfg(Cfg)
    ) u_record (
        .clk            (clk),
        .rst_n          (rst_n),
        .queue_cfg      (queue_cfg),
        .bag_valid      (bag_valid),
        .bag_entry      (bag_entry),
        .bag_target_addr(bag.target_addr),
        .target_read    (target_read),
        .target_entry   (target_entry),
        .target_addr    (target_addr),
        .select         (select),
        .select_record  (select_packet.record),
        .select_job     (select_packet.job),
        .select_queue   (select_queue),
        .written_valid  (written_valid),
        .written_queue  (written_queue),
        .written_job    (written_job),
        .written_bag    (written_bag),
        .written_error  (written_error),
        .grad_done_valid(grad_done_valid),
        .grad_done      (grad_done),
        .job_end        (job_end_q),
        .job_error      (job_error_q),
        .job_first_bad  (job_first_bad_q),
        .record_ready   (record_ready),
        .record_start   (record_start),
        .record_due     (record_due),
        .record_finish  (record_finish),
        .rec_run_valid  (rec_run_valid),
        .rec_run        (rec_run),
        .rec_run_ready  (rec_run_ready),
        .rec_beat_valid (rec_beat_valid),
        .rec_beat       (rec_beat),
        .rec_beat_ready (rec_beat_ready),
        .rec_done_valid (rec_done_valid),
        .rec_done       (rec_done),
        .job_done_valid (job_done_valid),
        .job_done       (job_done)
    );
  end else begin : g_stream
    // verilator lint_off UNUSEDSIGNAL
    logic unused_write;
    assign unused_write = ^{queue_cfg, rec_run_ready, rec_beat_ready, rec_done_valid, rec_done,
        grad_done_valid, grad_done, credit_valid, credit, head_moved, credit_take};
    // verilator lint_on UNUSEDSIGNAL

    assign credit_fit = '0;

    assign target_addr = '0;
    assign record_start = '0;
    assign record_due = '0;
    assign record_finish = '0;
    assign rec_run_valid = '0;
    assign rec_run = '0;
    assign rec_beat_valid = '0;
    assign rec_beat = '0;
    assign job_done_valid = stream_done_valid;
    assign job_done = stream_done;
  end

  // reciprocals for MEAN bags, one started a cycle into the pipelined divider
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      recip_want[entry] = entry_done_q[entry] && !entry_asked_q[entry] &&
          entry_mode_q[entry] == PoolMean && !entry_grad_q[entry];
    end
  end

  mrb_prio_enc #(
      .Width(Entries)
  ) u_recip_pick (
      .request    (recip_want),
      .grant      (recip_grant),
      .grant_index(recip_pick),
      .grant_valid(recip_start),
      .above      ()
  );

  // the count is read through the one-hot grant, not the index
  always_comb begin
    recip_rows = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      recip_rows = recip_rows | (recip_grant[entry] ? entry_rows_q[entry] : '0);
    end
  end

  mrb_fp_recip #(
      .TagWidth(EntryWidth)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_start),
      .count    (recip_rows),
      .in_tag   (recip_pick),
      .out_valid(recip_done),
      .result   (recip_value),
      .out_tag  (recip_entry)
  );

`ifndef SYNTHESIS
  mrb_out_queue_known :
  assert property (@(posedge clk) disable iff (!rst_n) select |-> !$isunknown(
      select_packet.record
  ));
  mrb_out_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      select && !select_packet.record |-> length_q[select_queue] != '0);
  mrb_out_bag_free :
  assert property (@(posedge clk) disable iff (!rst_n) bag_valid |-> !entry_done_q[bag_entry]);
  mrb_out_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid[0] |-> !entry_done_q[{
    1'b0, done[0].slot
  }]);
  mrb_out_job_end_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_end_valid && !job_end_ready |=> job_end_valid && $stable(
      job_end
  ));
  if (!Train) begin : g_stream_checks
    mrb_out_no_grad :
    assert property (@(posedge clk) disable iff (!rst_n) bag_valid |-> !bag.grad);
  end
  mrb_out_recip_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
      recip_done |-> entry_asked_q[recip_entry] && !entry_scaled_q[recip_entry]);

  // job[0] of each entry, which the design keeps only beside the head pointer
  logic [Entries-1:0] entry_job_check_q;

  always_ff @(posedge clk) begin
    if (bag_valid) entry_job_check_q[bag_entry] <= bag.job[0];
  end

  function automatic head_flags_t flags_of(input entry_t entry);
    head_flags_t flags;
    flags.grad = entry_grad_q[entry];
    flags.job  = entry_job_check_q[entry];
    flags.mean = entry_mode_q[entry] == PoolMean && !entry_grad_q[entry];
    return flags;
  endfunction

  for (genvar queue = 0; queue < Queues; queue++) begin : g_head_checks
    head_flags_t head_expected;
    head_flags_t next_expected;
    assign head_expected = flags_of(head_q[queue]);
    assign next_expected = flags_of(entry_next_q[head_q[queue]]);

    mrb_out_head_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        length_q[queue] != '0 |-> head_flags_q[queue] == head_expected);
    mrb_out_next_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        length_q[queue] > queue_count_t'(1) |-> entry_next_flags_q[head_q[queue]] == next_expected);
  end
`endif

endmodule

module mrb_out_record
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    localparam int unsigned Queues = Cfg.num_queues,
    localparam int unsigned Entries = NumPorts * MaxSlotsPerPipe,
    localparam int unsigned EntryWidth = $clog2(Entries)
) (
    input logic clk,
    input logic rst_n,
    input queue_cfg_t [MaxQueues-1:0] queue_cfg,
    input logic bag_valid,
    input logic [EntryWidth-1:0] bag_entry,
    input addr_t bag_target_addr,
    input logic target_read,
    input logic [EntryWidth-1:0] target_entry,
    output addr_t target_addr,
    input logic select,
    input logic select_record,
    input logic select_job,
    input queue_t select_queue,
    input logic [NumPorts-1:0] written_valid,
    input queue_t [NumPorts-1:0] written_queue,
    input logic [NumPorts-1:0] written_job,
    input bag_idx_t [NumPorts-1:0] written_bag,
    input logic [NumPorts-1:0] written_error,
    input logic grad_done_valid,
    input grad_done_t grad_done,
    input job_end_t job_end[Queues],
    input logic [Queues-1:0] job_error,
    input logic [31:0] job_first_bad[Queues],
    input logic [Queues-1:0] record_ready,
    output logic [Queues-1:0] record_start,
    output logic [Queues-1:0] record_due,
    output logic [Queues-1:0] record_finish,
    output logic [NumPorts-1:0] rec_run_valid,
    output write_run_t [NumPorts-1:0] rec_run,
    input logic [NumPorts-1:0] rec_run_ready,
    output logic [NumPorts-1:0] rec_beat_valid,
    output write_beat_t [NumPorts-1:0] rec_beat,
    input logic [NumPorts-1:0] rec_beat_ready,
    input logic [NumPorts-1:0] rec_done_valid,
    input write_done_t [NumPorts-1:0] rec_done,
    output logic job_done_valid,
    output job_done_t job_done
);

  localparam int unsigned PendingWidth = 12;

  typedef logic [PendingWidth-1:0] pending_t;

  // records use port 0 only, and their tags are queue numbers
  // verilator lint_off UNUSEDSIGNAL
  logic unused_record;
  assign unused_record = ^{rec_run_ready[1], rec_beat_ready[1], rec_done_valid[1], rec_done[1],
      rec_done[0].tag};
  // verilator lint_on UNUSEDSIGNAL

  logic        [Queues-1:0]       record_want;
  logic        [Queues-1:0]       record_due_q;
  logic        [Queues-1:0]       record_busy_q;
  err_code_e                      record_code_q  [Queues];
  logic        [      31:0]       record_bad_q   [Queues];
  pending_t    [       1:0]       pending_q      [Queues];
  logic        [       1:0]       write_error_q  [Queues];
  logic        [       1:0][31:0] write_bad_q    [Queues];
  logic        [       1:0]       optim_error_q  [Queues];
  logic        [       1:0][31:0] optim_bad_q    [Queues];
  queue_t                         record_pick;
  logic                           record_any;
  logic                           record_issue;
  queue_t                         record_pick_q;
  logic                           record_build_q;
  cpl_record_t                    record_out;
  addr_t                          record_addr;
  logic                           record_stage_q;
  logic                           record_sent_q;
  write_run_t                     record_run_q;
  data_t                          record_data_q;
  logic                           count_select_q;
  queue_t                         count_queue_q;
  logic                           count_job_q;

  // target addresses by pipe and slot
  mrb_ram_1r1w #(
      .Width(AddrWidth),
      .Depth(Entries)
  ) u_target_ram (
      .clk         (clk),
      .read_enable (target_read),
      .read_addr   (target_entry),
      .rdata       (target_addr),
      .write_enable(bag_valid),
      .write_addr  (bag_entry),
      .wdata       (bag_target_addr)
  );

  // A bag is counted a cycle after its select, which keeps the queue arbiter of mrb_out off
  // the counters. Its job's record cannot be due earlier, because the due flag is set two
  // cycles after the last bag of the job is selected.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_select_q <= 1'b0;
      count_queue_q  <= '0;
      count_job_q    <= 1'b0;
    end else begin
      count_select_q <= select && !select_record;
      count_queue_q  <= select_queue;
      count_job_q    <= select_job;
    end
  end

  // writes and gradient rows still owed by each job, by queue and job[0]
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue = 0; queue < Queues; queue++) begin
        for (int parity = 0; parity < 2; parity++) begin
          pending_q[queue][parity]     <= '0;
          write_error_q[queue][parity] <= 1'b0;
          write_bad_q[queue][parity]   <= NoBadBag;
          optim_error_q[queue][parity] <= 1'b0;
          optim_bad_q[queue][parity]   <= NoBadBag;
        end
      end
    end else begin
      for (int queue = 0; queue < Queues; queue++) begin
        for (int parity = 0; parity < 2; parity++) begin
          pending_t count;
          logic [31:0] write_bad;
          logic [31:0] optim_bad;
          count = pending_q[queue][parity];
          write_bad = write_bad_q[queue][parity];
          optim_bad = optim_bad_q[queue][parity];
          if (count_select_q && count_queue_q == queue_t'(queue) && count_job_q == 1'(parity)) begin
            count = count + 1'b1;
          end
          for (int port = 0; port < NumPorts; port++) begin
            if (written_valid[port] && written_queue[port] == queue_t'(queue) &&
                written_job[port] == 1'(parity)) begin
              count = count - 1'b1;
              if (written_error[port]) begin
                write_error_q[queue][parity] <= 1'b1;
                if (32'(written_bag[port]) < write_bad) write_bad = 32'(written_bag[port]);
              end
            end
          end
          if (grad_done_valid && grad_done.queue_id == queue_t'(queue) &&
              grad_done.job[0] == 1'(parity)) begin
            count = count - 1'b1;
            if (grad_done.error) begin
              optim_error_q[queue][parity] <= 1'b1;
              if (32'(grad_done.bag) < optim_bad) optim_bad = 32'(grad_done.bag);
            end
          end
          pending_q[queue][parity]   <= count;
          write_bad_q[queue][parity] <= write_bad;
          optim_bad_q[queue][parity] <= optim_bad;
          if (record_build_q && record_pick_q == queue_t'(queue) &&
              job_end[queue].job[0] == 1'(parity)) begin
            write_error_q[queue][parity] <= 1'b0;
            write_bad_q[queue][parity]   <= NoBadBag;
            optim_error_q[queue][parity] <= 1'b0;
            optim_bad_q[queue][parity]   <= NoBadBag;
          end
        end
      end
    end
  end

  // a record is due once every bag is out, and written once nothing is owed
  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      record_start[queue] = record_ready[queue];
      record_want[queue] = record_due_q[queue] && !record_busy_q[queue] &&
          pending_q[queue][job_end[queue].job[0]] == '0;
      record_finish[queue] = rec_done_valid[0] && queue_t'(rec_done[0].tag) == queue_t'(queue);
    end
  end

  mrb_rr_arb #(
      .Width(Queues)
  ) u_record_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (record_want),
      .advance    (record_issue),
      .grant      (),
      .grant_index(record_pick),
      .grant_valid(record_any)
  );

  assign record_issue = record_any && !record_stage_q;
  assign record_due   = record_due_q;

  // the fetch addresses of a job end are not part of its record
  // verilator lint_off UNUSEDSIGNAL
  job_end_t ending_record;
  // verilator lint_on UNUSEDSIGNAL

  // The record is built in the cycle after its pick, so the arbiter does not
  // reach the address adder and the bad bag compares.
  always_comb begin
    ring_idx_t        ring_offset;
    logic      [31:0] bad;
    logic             parity;
    ending_record = job_end[record_pick_q];
    parity = ending_record.job[0];
    ring_offset = ending_record.ring_index &
        ((ring_idx_t'(1) << queue_cfg[record_pick_q].ring_log2) - ring_idx_t'(1));
    bad = record_bad_q[record_pick_q];
    if (write_bad_q[record_pick_q][parity] < bad) bad = write_bad_q[record_pick_q][parity];
    if (optim_bad_q[record_pick_q][parity] < bad) bad = optim_bad_q[record_pick_q][parity];
    record_out = '0;
    record_out.tag = ending_record.tag;
    record_out.error = record_code_q[record_pick_q] != ErrNone ? record_code_q[record_pick_q] :
        optim_error_q[record_pick_q][parity] ? ErrOptimMem :
        write_error_q[record_pick_q][parity] ? ErrOutWrite : ErrNone;
    record_out.queue_id = record_pick_q;
    record_out.op = ending_record.op;
    record_out.ring_index = 32'(ending_record.ring_index);
    record_out.first_bad_bag = bad;
    record_out.bags_done = 32'(ending_record.bags);
    record_out.version = ending_record.version;
    record_addr = queue_cfg[record_pick_q].cpl_base + addr_t'({ring_offset, 6'b000000});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_due_q   <= '0;
      record_busy_q  <= '0;
      record_stage_q <= 1'b0;
      record_sent_q  <= 1'b0;
      record_build_q <= 1'b0;
      record_pick_q  <= '0;
    end else begin
      for (int queue = 0; queue < Queues; queue++) begin
        if (record_start[queue]) record_due_q[queue] <= 1'b1;
        if (record_finish[queue]) begin
          record_due_q[queue]  <= 1'b0;
          record_busy_q[queue] <= 1'b0;
        end
      end
      record_build_q <= record_issue;
      if (record_issue) begin
        record_busy_q[record_pick] <= 1'b1;
        record_stage_q <= 1'b1;
        record_pick_q <= record_pick;
      end else if (rec_beat_valid[0] && rec_beat_ready[0]) begin
        record_stage_q <= 1'b0;
        record_sent_q  <= 1'b0;
      end else if (rec_run_valid[0] && rec_run_ready[0]) begin
        record_sent_q <= 1'b1;
      end
    end
  end

  // the record's code and bad bag, first as held at the due point, then as written
  always_ff @(posedge clk) begin
    for (int queue = 0; queue < Queues; queue++) begin
      if (record_start[queue]) begin
        record_code_q[queue] <= job_end[queue].error != ErrNone ? job_end[queue].error :
            job_error[queue] ? ErrRowRead : ErrNone;
        record_bad_q[queue] <= job_end[queue].first_bad_bag < job_first_bad[queue] ?
            job_end[queue].first_bad_bag : job_first_bad[queue];
      end
    end
    if (record_build_q) begin
      record_code_q[record_pick_q] <= record_out.error;
      record_bad_q[record_pick_q]  <= record_out.first_bad_bag;
      record_run_q.addr            <= record_addr;
      record_run_q.beats           <= beat_count_t'(1);
      record_run_q.tag             <= write_tag_t'(record_pick_q);
      record_data_q                <= cpl_record_encode(record_out);
    end
  end

  always_comb begin
    rec_run_valid     = '0;
    rec_run           = '0;
    rec_beat_valid    = '0;
    rec_beat          = '0;
    rec_run_valid[0]  = record_stage_q && !record_build_q && !record_sent_q;
    rec_run[0]        = record_run_q;
    rec_beat_valid[0] = record_stage_q && record_sent_q;
    rec_beat[0].data  = record_data_q;
    rec_beat[0].strb  = '1;
    rec_beat[0].last  = 1'b1;
  end

  // a failed record write is reported against no bag, unless the job had its own error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_done_valid <= 1'b0;
      job_done       <= '0;
    end else begin
      job_done_valid <= rec_done_valid[0];
      if (rec_done_valid[0]) begin
        job_done.queue_id      <= queue_t'(rec_done[0].tag);
        job_done.tag           <= job_end[queue_t'(rec_done[0].tag)].tag;
        job_done.error         <= record_code_q[queue_t'(rec_done[0].tag)];
        job_done.first_bad_bag <= record_bad_q[queue_t'(rec_done[0].tag)];
        if (rec_done[0].error && record_code_q[queue_t'(rec_done[0].tag)] == ErrNone) begin
          job_done.error         <= ErrOutWrite;
          job_done.first_bad_bag <= NoBadBag;
        end
      end
    end
  end

`ifndef SYNTHESIS
  mrb_out_record_done_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_done_valid[0] |-> record_due[queue_t'(rec_done[0].tag)]);
  // bags selected while a record is due belong to the next job of its queue
  mrb_out_record_two_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
      select && !select_record && record_due_q[select_queue] |->
      select_job != job_end[select_queue].job[0]);
  mrb_out_record_count_next_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_select_q && record_due_q[count_queue_q] |->
      count_job_q != job_end[count_queue_q].job[0]);
`endif

endmodule

module tb_mrb_out;
  import mrb_pkg::*;
  import mrb_tb_fp_pkg::*;

  localparam mrb_cfg_t Cfg = MrbDefaultCfg;
  localparam int unsigned Queues = 4;
  localparam int unsigned TargetJobs = 400;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned RateJobs = 8;
  localparam int unsigned RateBags = 250;
  localparam real RateTarget = 0.95;

  // one bag held by the testbench pool model
  class bag_item;
    logic pipe;
    slot_t slot;
    queue_t queue_id;
    bag_idx_t index;
    pool_mode_e mode;
    out_fmt_e out_fmt;
    int dim;
    int rows;
    bit error;
    count_idx_t count_idx;
    logic [31:0] value[MaxDim];
    longint unsigned dispatch_at;
    longint unsigned done_at;
    bit done_sent;
  endclass

  typedef struct {
    data_t        data;
    strb_t        keep;
    logic         last;
    stream_user_t user;
    logic         pipe;
    slot_t        slot;
    count_idx_t   count_idx;
  } beat_t;

  logic clk;
  logic rst_n;
  logic bag_valid;
  bag_ctx_t bag;
  logic job_end_valid;
  job_end_t job_end;
  logic job_end_ready;
  logic [MaxQueues-1:0] job_end_room;
  logic [NumPorts-1:0] done_valid;
  bag_done_t [NumPorts-1:0] done;
  logic [NumPorts-1:0] drain_valid;
  slot_t [NumPorts-1:0] drain_slot;
  logic [NumPorts-1:0] drain_ready;
  logic [NumPorts-1:0] acc_valid;
  acc_beat_t [NumPorts-1:0] acc;
  logic [NumPorts-1:0] acc_ready;
  stream_req_t stream_req;
  stream_rsp_t stream_rsp;
  logic [NumPorts-1:0] slot_free_valid;
  slot_free_t [NumPorts-1:0] slot_free;
  logic [NumPorts-1:0] count_release_valid;
  count_idx_t [NumPorts-1:0] count_release_idx;
  logic job_done_valid;
  job_done_t job_done;
  logic stream_beat_event;

  mrb_out #(
      .Cfg(Cfg)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .bag_valid          (bag_valid),
      .bag                (bag),
      .job_end_valid      (job_end_valid),
      .job_end            (job_end),
      .job_end_ready      (job_end_ready),
      .job_end_room       (job_end_room),
      .done_valid         (done_valid),
      .done               (done),
      .drain_valid        (drain_valid),
      .drain_slot         (drain_slot),
      .drain_ready        (drain_ready),
      .acc_valid          (acc_valid),
      .acc                (acc),
      .acc_ready          (acc_ready),
      .stream_req         (stream_req),
      .stream_rsp         (stream_rsp),
      .slot_free_valid    (slot_free_valid),
      .slot_free          (slot_free),
      .count_release_valid(count_release_valid),
      .count_release_idx  (count_release_idx),
      .job_done_valid     (job_done_valid),
      .job_done           (job_done),
      .stream_beat_event  (stream_beat_event)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  bag_item slots[NumPorts][MaxSlotsPerPipe];
  bag_item waiting[$];
  bag_item draining[NumPorts][$];
  int drain_beat[NumPorts];
  beat_t expected[Queues][$];
  job_done_t expected_done[Queues][$];
  int unsigned seed;
  longint unsigned cycle;
  longint unsigned last_progress;
  int jobs_started;
  int jobs_done;
  int vectors;
  int beats_seen;
  int events_seen;
  bit generate_on;
  bit force_bag;
  int tready_percent;

  // directed bags, dispatched in order at set cycles
  bag_item directed[$];
  bag_item send;
  bit directed_watch;
  bit directed_met;

  // full-rate phase
  bit rate_mode;
  bit rate_single_row;
  int rate_jobs;
  int rate_vectors;
  longint unsigned rate_first;
  longint unsigned rate_last;

  // per queue job generator
  int job_left[Queues];
  int job_bags[Queues];
  bit job_open[Queues];
  bit job_error[Queues];
  logic [31:0] job_first_bad[Queues];
  pool_mode_e job_mode[Queues];
  out_fmt_e job_fmt[Queues];
  int job_dim[Queues];
  logic [31:0] job_tag[Queues];
  err_code_e job_fetch_error[Queues];
  logic [31:0] job_fetch_bad[Queues];
  job_end_t end_queue[$];
  int ends_pending;

  function automatic void fail(input string reason);
    $display("FAIL tb_mrb_out: %s", reason);
    $fatal(1);
  endfunction

  function automatic int random_range(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic logic [31:0] random_value();
    logic [31:0] value;
    value = $urandom;
    case ($urandom % 16)
      0: value[30:23] = 8'(random_range(0, 3));
      1: value[30:0] = '0;
      2: value[30:23] = 8'(random_range(140, 160));
      default: value[30:23] = 8'(random_range(100, 140));
    endcase
    return value;
  endfunction

  // expected stream beats of one vector
  function automatic void expect_vector(input bag_item item);
    logic [31:0] scale;
    int width;
    int bytes;
    int beats;
    logic [7:0] image[];
    scale = 32'h3f80_0000;
    if (item.mode == PoolMean) scale = item.rows == 0 ? '0 : real_to_fp32(1.0 / real'(item.rows));
    width = item.out_fmt == OutFp32 ? 4 : 2;
    bytes = item.dim * width;
    beats = (bytes + 63) / 64;
    image = new[beats * 64];
    foreach (image[i]) image[i] = '0;
    for (int e = 0; e < item.dim; e++) begin
      logic [31:0] scaled;
      logic [15:0] half;
      scaled = fp32_mul(item.value[e], scale);
      case (item.out_fmt)
        OutFp32: for (int k = 0; k < 4; k++) image[4*e+k] = scaled[8*k+:8];
        OutBf16: begin
          half = real_to_bf16(fp32_to_real(scaled));
          image[2*e] = half[7:0];
          image[2*e+1] = half[15:8];
        end
        default: begin
          half = real_to_fp16(fp32_to_real(scaled));
          image[2*e] = half[7:0];
          image[2*e+1] = half[15:8];
        end
      endcase
    end
    for (int b = 0; b < beats; b++) begin
      beat_t beat;
      beat.data = '0;
      beat.keep = '0;
      for (int k = 0; k < 64; k++) begin
        beat.data[8*k+:8] = image[64*b+k];
        beat.keep[k] = 64 * b + k < bytes;
      end
      beat.last = b == beats - 1;
      beat.user = '0;
      beat.user.kind = KindVector;
      beat.user.error = item.error;
      beat.user.bag = item.index;
      beat.pipe = item.pipe;
      beat.slot = item.slot;
      beat.count_idx = item.count_idx;
      expected[item.queue_id].push_back(beat);
    end
  endfunction

  function automatic void expect_record(input queue_t queue_id, input job_end_t ending,
                                        input logic [31:0] first_bad, input bit any_error);
    cpl_record_t record;
    beat_t beat;
    job_done_t job;
    record = '0;
    record.tag = ending.tag;
    record.error = ending.error != ErrNone ? ending.error : any_error ? ErrRowRead : ErrNone;
    record.queue_id = queue_id;
    record.op = ending.op;
    record.ring_index = 32'(ending.ring_index);
    record.first_bad_bag = ending.first_bad_bag < first_bad ? ending.first_bad_bag : first_bad;
    record.bags_done = 32'(ending.bags);
    record.version = ending.version;
    beat.data = cpl_record_encode(record);
    beat.keep = '1;
    beat.last = 1'b1;
    beat.user = '0;
    beat.user.kind = KindRecord;
    beat.user.error = record.error != ErrNone;
    beat.pipe = 1'b0;
    beat.slot = '0;
    beat.count_idx = '0;
    expected[queue_id].push_back(beat);
    job.queue_id = queue_id;
    job.error = record.error;
    job.first_bad_bag = record.first_bad_bag;
    job.tag = record.tag;
    expected_done[queue_id].push_back(job);
  endfunction

  function automatic bag_item directed_bag(input logic pipe, input int slot, input int index,
                                           input pool_mode_e mode, input int rows);
    bag_item item;
    item = new();
    item.pipe = pipe;
    item.slot = slot_t'(slot);
    item.queue_id = '0;
    item.index = bag_idx_t'(index);
    item.mode = mode;
    item.out_fmt = OutFp32;
    item.dim = 16;
    item.rows = rows;
    item.error = 1'b0;
    item.count_idx = count_idx_t'($urandom);
    item.done_at = '1;
    item.done_sent = 1'b0;
    for (int e = 0; e < MaxDim; e++) item.value[e] = random_value();
    return item;
  endfunction

  function automatic void directed_end(input int bags);
    job_end_t ending;
    ending = '0;
    ending.op = OpLookup;
    ending.tag = $urandom;
    ending.ring_index = ring_idx_t'($urandom);
    ending.bags = bag_count_t'(bags);
    ending.error = ErrNone;
    ending.first_bad_bag = NoBadBag;
    ending.version = 32'd7;
    end_queue.push_back(ending);
    ends_pending++;
    expect_record('0, ending, NoBadBag, 1'b0);
  endfunction

  function automatic void clear_state();
    foreach (slots[p, s]) slots[p][s] = null;
    waiting.delete();
    foreach (draining[p]) begin
      draining[p].delete();
      drain_beat[p] = 0;
    end
    foreach (expected[q]) begin
      expected[q].delete();
      expected_done[q].delete();
      job_open[q] = 1'b0;
    end
    end_queue.delete();
    ends_pending = 0;
    beats_seen   = 0;
    events_seen  = 0;
  endfunction

  // dispatch, pool model and stream sink
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bag_valid     <= 1'b0;
      bag           <= '0;
      job_end_valid <= 1'b0;
      job_end       <= '0;
      done_valid    <= '0;
      done          <= '0;
      drain_ready   <= '0;
      acc_valid     <= '0;
      acc           <= '0;
      stream_rsp    <= '0;
      clear_state();
    end else begin
      cycle <= cycle + 1;
      bag_valid <= 1'b0;
      done_valid <= '0;

      // stream
      if (stream_req.tvalid && stream_rsp.tready) begin
        beat_t  want;
        queue_t queue_id;
        queue_id = stream_req.tid;
        if (expected[queue_id].size() == 0)
          fail($sformatf("unexpected beat on queue %0d", queue_id));
        want = expected[queue_id].pop_front();
        if (stream_req.tkeep !== want.keep || stream_req.tlast !== want.last ||
            stream_req.tuser !== want.user) begin
          fail($sformatf(
               "queue %0d sideband: keep %h/%h last %b/%b user %h/%h",
               queue_id,
               stream_req.tkeep,
               want.keep,
               stream_req.tlast,
               want.last,
               stream_req.tuser,
               want.user
               ));
        end
        if (!(want.user.kind == KindVector && want.user.error)) begin
          for (int k = 0; k < 64; k++) begin
            if (want.keep[k] && stream_req.tdata[8*k+:8] !== want.data[8*k+:8]) begin
              fail($sformatf(
                   "queue %0d bag %0d byte %0d: %h, want %h",
                   queue_id,
                   want.user.bag,
                   k,
                   stream_req.tdata[8*k+:8],
                   want.data[8*k+:8]
                   ));
            end
          end
        end
        if (want.last && want.user.kind == KindVector) begin
          vectors++;
          if (rate_mode) begin
            if (rate_vectors == 0) rate_first = cycle;
            rate_last = cycle;
            rate_vectors++;
          end
        end
        beats_seen++;
        last_progress = cycle;
      end
      if (stream_beat_event) events_seen++;
      stream_rsp.tready <= $urandom % 100 < tready_percent;

      // pulses of accepted beats
      for (int p = 0; p < NumPorts; p++) begin
        if (slot_free_valid[p]) begin
          bag_item item;
          item = slots[p][slot_free[p].slot];
          if (item == null || slot_free[p].pipe != 1'(p) || slot_free[p].queue_id != item.queue_id)
            fail("slot free of an unknown slot");
          if (!count_release_valid[p] || count_release_idx[p] != item.count_idx)
            fail("count release");
          slots[p][slot_free[p].slot] = null;
        end else if (count_release_valid[p]) begin
          fail("count release without slot free");
        end
      end
      if (job_done_valid) begin
        job_done_t want;
        if (expected_done[job_done.queue_id].size() == 0) fail("unexpected job done");
        want = expected_done[job_done.queue_id].pop_front();
        if (job_done != want) fail($sformatf("job done %p, want %p", job_done, want));
        jobs_done++;
      end

      // pool model: done pulses, drains and accumulator beats
      for (int p = 0; p < NumPorts; p++) begin
        if (drain_valid[p] && drain_ready[p]) begin
          bag_item item;
          item = slots[p][drain_slot[p]];
          if (item == null || !item.done_sent) fail("drain of a bag not done");
          draining[p].push_back(item);
        end
        if (acc_valid[p] && acc_ready[p]) begin
          drain_beat[p]++;
          acc_valid[p] <= 1'b0;
          if (acc[p].last) begin
            void'(draining[p].pop_front());
            drain_beat[p] = 0;
          end
        end
        if (draining[p].size() != 0 && (!acc_valid[p] || acc_ready[p]) &&
            (rate_mode || $urandom % 4 != 0) && drain_beat[p] < (draining[p][0].dim + 15) / 16) begin
          acc_beat_t beat;
          for (int lane = 0; lane < 16; lane++) begin
            int e;
            e = 16 * drain_beat[p] + lane;
            beat.data[32*lane+:32] = e < draining[p][0].dim ? draining[p][0].value[e] : '0;
          end
          beat.last = drain_beat[p] == (draining[p][0].dim + 15) / 16 - 1;
          acc_valid[p] <= 1'b1;
          acc[p] <= beat;
        end
        drain_ready[p] <= rate_mode ? draining[p].size() < 4 :
            draining[p].size() == 0 && $urandom % 3 != 0;
      end
      begin
        bit done_now[NumPorts];
        int index;
        foreach (done_now[p]) done_now[p] = 1'b0;
        index = 0;
        while (index < waiting.size()) begin
          bag_item item;
          item = waiting[index];
          if (cycle >= item.done_at && !done_now[item.pipe] && (rate_mode || done_now[!item.pipe] == 0))
          begin
            done_now[item.pipe] = 1'b1;
            done_valid[item.pipe] <= 1'b1;
            done[item.pipe].slot  <= item.slot;
            done[item.pipe].rows  <= 17'(item.rows);
            done[item.pipe].error <= item.error;
            item.done_sent = 1'b1;
            waiting.delete(index);
          end else begin
            index++;
          end
        end
      end

      // job ends
      if (job_end_valid && job_end_ready) begin
        job_end_valid <= 1'b0;
        ends_pending--;
      end
      if ((!job_end_valid || job_end_ready) && end_queue.size() != 0) begin
        job_end_valid <= 1'b1;
        job_end <= end_queue.pop_front();
      end

      // dispatch one bag a cycle
      send = null;
      if (directed.size() != 0 && cycle >= directed[0].dispatch_at) send = directed.pop_front();
      if (generate_on && ($urandom % 3 == 0 || force_bag || rate_mode)) begin
        queue_t queue_id;
        queue_id = rate_mode ? '0 : queue_t'($urandom % Queues);
        if (!job_open[queue_id] && rate_mode && rate_jobs < RateJobs && ends_pending == 0) begin
          job_open[queue_id] = 1'b1;
          job_left[queue_id] = RateBags;
          job_bags[queue_id] = 0;
          job_error[queue_id] = 1'b0;
          job_first_bad[queue_id] = NoBadBag;
          job_mode[queue_id] = PoolMean;
          job_fmt[queue_id] = OutFp32;
          job_dim[queue_id] = 8;
          job_tag[queue_id] = $urandom;
          job_fetch_error[queue_id] = ErrNone;
          job_fetch_bad[queue_id] = NoBadBag;
          rate_jobs++;
        end else if (!job_open[queue_id] && !rate_mode && jobs_started < TargetJobs &&
                     ends_pending == 0) begin
          job_open[queue_id] = 1'b1;
          job_left[queue_id] = $urandom % 4 == 0 ? 0 : random_range(1, 8);
          job_bags[queue_id] = 0;
          job_error[queue_id] = 1'b0;
          job_first_bad[queue_id] = NoBadBag;
          job_mode[queue_id] = pool_mode_e'($urandom % 4);
          job_fmt[queue_id] = out_fmt_e'($urandom % 3);
          job_dim[queue_id] = 8 * random_range(1, $urandom % 4 == 0 ? 64 : 12);
          job_tag[queue_id] = $urandom;
          job_fetch_error[queue_id] = $urandom % 10 == 0 ? ErrIndexRange : ErrNone;
          job_fetch_bad[queue_id] = job_fetch_error[queue_id] != ErrNone ? 32'(random_range(0, 8)) :
              NoBadBag;
          jobs_started++;
        end
        if (job_open[queue_id] && job_left[queue_id] == 0) begin
          job_end_t ending;
          ending = '0;
          ending.queue_id = queue_id;
          ending.op = OpLookup;
          ending.tag = job_tag[queue_id];
          ending.ring_index = ring_idx_t'(jobs_started);
          ending.bags = bag_count_t'(job_bags[queue_id]);
          ending.error = job_fetch_error[queue_id];
          ending.first_bad_bag = job_fetch_bad[queue_id];
          ending.version = 32'(queue_id) + 32'd7;
          end_queue.push_back(ending);
          ends_pending++;
          expect_record(queue_id, ending, job_first_bad[queue_id], job_error[queue_id]);
          job_open[queue_id] = 1'b0;
        end else if (job_open[queue_id] && ends_pending == 0) begin
          int   free [$];
          logic pipe;
          pipe = 1'($urandom);
          free.delete();
          for (int s = 0; s < MaxSlotsPerPipe; s++) if (slots[pipe][s] == null) free.push_back(s);
          if (free.size() == 0 && rate_mode) begin
            pipe = !pipe;
            for (int s = 0; s < MaxSlotsPerPipe; s++) if (slots[pipe][s] == null) free.push_back(s);
          end
          if (free.size() != 0) begin
            bag_item item;
            item = new();
            item.pipe = pipe;
            item.slot = slot_t'(free[$urandom%free.size()]);
            item.queue_id = queue_id;
            item.index = bag_idx_t'(job_bags[queue_id]);
            item.mode = job_mode[queue_id];
            item.out_fmt = job_fmt[queue_id];
            item.dim = job_dim[queue_id];
            item.rows = $urandom % 4 == 0 ? random_range(0, 3) : random_range(1, 70000) % 65536;
            item.error = $urandom % 20 == 0;
            item.count_idx = count_idx_t'($urandom);
            item.done_at = cycle + 2 + $urandom % 60;
            if (rate_mode) begin
              item.rows = rate_single_row ? 1 : random_range(1, 65535);
              item.error = 1'b0;
              item.done_at = cycle + 2;
            end
            for (int e = 0; e < MaxDim; e++) item.value[e] = random_value();
            if (item.error) begin
              job_error[queue_id] = 1'b1;
              if (32'(item.index) < job_first_bad[queue_id])
                job_first_bad[queue_id] = 32'(item.index);
            end
            expect_vector(item);
            send = item;
            job_bags[queue_id]++;
            job_left[queue_id]--;
          end
        end
        force_bag = 1'b0;
      end
      if (send != null) begin
        slots[send.pipe][send.slot] = send;
        waiting.push_back(send);
        bag_valid <= 1'b1;
        bag <= '0;
        bag.queue_id <= send.queue_id;
        bag.pipe <= send.pipe;
        bag.slot <= send.slot;
        bag.bag <= send.index;
        bag.pool <= send.mode;
        bag.out_fmt <= send.out_fmt;
        bag.dim <= dim_t'(send.dim);
        bag.count_idx <= send.count_idx;
      end

      if (cycle - last_progress > WatchdogCycles) fail("no progress");
    end
  end

  function automatic int pending();
    int count;
    count = waiting.size() + ends_pending;
    foreach (expected[q]) count += expected[q].size();
    foreach (job_open[q]) count += int'(job_open[q]);
    return count;
  endfunction

  `include "mrb_out_room_check.svh"

  // the directed case must reach a pop of a one-bag list beside a push to it
  always @(posedge clk) begin
    if (directed_watch && dut.list_pop[0] && dut.list_push[0] && dut.length_q[0] == 1 &&
        bag.pool == PoolMean) begin
      directed_met <= 1'b1;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    cycle = 0;
    last_progress = 0;
    generate_on = 1'b0;
    tready_percent = 70;
    rate_mode = 1'b0;
    rate_jobs = 0;
    rate_vectors = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    generate_on = 1'b1;
    while (jobs_started < TargetJobs / 2) @(posedge clk);

    // reset in mid traffic, then a bag in the first cycle
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    force_bag = 1'b1;
    rst_n = 1'b1;
    while (jobs_started < TargetJobs) @(posedge clk);

    // let every job end
    while (pending() != 0) begin
      foreach (job_open[q]) if (job_open[q]) job_left[q] = 0;
      @(posedge clk);
    end
    generate_on = 1'b0;
    repeat (50) @(posedge clk);
    if (events_seen != beats_seen) fail("stream beat events");

    // MEAN of dimension 8 at one vector a cycle, one row per bag, then distinct row counts
    tready_percent = 100;
    for (int phase = 0; phase < 2; phase++) begin
      real   rate;
      string rows_label;
      rate_single_row = phase == 0;
      rows_label = rate_single_row ? "one row per bag" : "distinct row counts";
      rate_jobs = 0;
      rate_vectors = 0;
      rate_mode = 1'b1;
      generate_on = 1'b1;
      while (rate_jobs < RateJobs || pending() != 0) @(posedge clk);
      generate_on = 1'b0;
      repeat (50) @(posedge clk);
      rate_mode = 1'b0;
      rate = real'(rate_vectors - 1) / real'(rate_last - rate_first);
      $display("MEAN dim 8, %0s: %0d vectors, %.3f vectors per cycle", rows_label, rate_vectors,
               rate);
      if (rate_vectors != RateJobs * RateBags) fail("full-rate phase lost vectors");
      if (rate < RateTarget) fail($sformatf("MEAN output rate %.3f below %.2f", rate, RateTarget));
    end
    if (events_seen != beats_seen) fail("stream beat events");

    // A lone SUM bag leaves the head of queue 0 in the cycle the first bag of a MEAN job is
    // pushed there. Its slot first links to a SUM bag, so a head taking that stale link would
    // see no MEAN bit and send the vector unscaled.
    begin
      bag_item first;
      bag_item second;
      bag_item head;
      bag_item mean;
      directed_met = 1'b0;
      first = directed_bag(1'b0, 0, 0, PoolSum, 2);
      second = directed_bag(1'b0, 1, 1, PoolSum, 2);
      first.dispatch_at = cycle + 2;
      first.done_at = cycle + 4;
      second.dispatch_at = cycle + 3;
      second.done_at = cycle + 6;
      expect_vector(first);
      expect_vector(second);
      directed.push_back(first);
      directed.push_back(second);
      while (directed.size() != 0) @(posedge clk);
      directed_end(2);
      while (pending() != 0) @(posedge clk);
      repeat (20) @(posedge clk);

      head = directed_bag(1'b0, 0, 0, PoolSum, 2);
      head.dispatch_at = cycle + 2;
      expect_vector(head);
      directed.push_back(head);
      while (directed.size() != 0) @(posedge clk);
      directed_end(1);
      while (ends_pending != 0) @(posedge clk);
      repeat (4) @(posedge clk);

      mean = directed_bag(1'b1, 0, 0, PoolMean, 3);
      head.done_at = cycle + 4;
      mean.dispatch_at = head.done_at + 1;
      mean.done_at = mean.dispatch_at + 2;
      expect_vector(mean);
      directed_watch = 1'b1;
      directed.push_back(mean);
      while (directed.size() != 0) @(posedge clk);
      directed_end(1);
      while (pending() != 0) @(posedge clk);
      repeat (20) @(posedge clk);
      directed_watch = 1'b0;
      if (!directed_met) fail("directed case: no pop of a one-bag list beside a MEAN push");
    end

    if (events_seen != beats_seen) fail("stream beat events");
    $display("jobs %0d, vectors %0d, beats %0d", jobs_done, vectors, beats_seen);
    $display("PASS tb_mrb_out");
    $finish;
  end

endmodule

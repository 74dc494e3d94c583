module tb_mrb_out_train;
  import mrb_pkg::*;
  import mrb_tb_fp_pkg::*;

  localparam int unsigned Queues = 4;

  // An optimizer of 8 rows, so that the rows the model holds fill it with the few gradient jobs
  // that the bench keeps open. Its rings hold the kept space of an FP32 row of dimension 512
  // three times over in the gradient ring and twice in each row ring.
  function automatic mrb_cfg_t small_optimizer(input mrb_cfg_t base);
    mrb_cfg_t cfg;
    cfg = base;
    cfg.num_queues = Queues;
    cfg.optim_rows = 8;
    cfg.optim_beats = 256;
    return cfg;
  endfunction

  localparam mrb_cfg_t Cfg = small_optimizer(MrbTrainCfg);
  localparam int unsigned TargetJobs = 300;
  localparam int unsigned WatchdogCycles = 20000;
  localparam logic [47:0] OutputBase = 48'h7f12_3400_0000;

  // one bag held by the testbench pool model
  class bag_item;
    logic pipe;
    slot_t slot;
    queue_t queue_id;
    int job;
    bag_idx_t index;
    bit grad;
    pool_mode_e mode;
    out_fmt_e out_fmt;
    int dim;
    int rows;
    bit error;
    count_idx_t count_idx;
    addr_t addr;
    logic [31:0] value[MaxDim];
    logic [7:0] image[];
    int bytes;
    int beats;
    longint unsigned done_at;
    bit done_sent;
    bit headed;
    bit taken;
  endclass

  // one job, from its first bag to its job done
  class job_item;
    queue_t queue_id;
    int number;
    job_op_e op;
    logic [31:0] tag;
    ring_idx_t ring_index;
    int bags;
    int dispatched;
    int owed;
    bit ended;
    bit recorded;
    err_code_e fetch_error;
    logic [31:0] fetch_bad;
    bit row_error;
    bit optim_error;
    bit write_error;
    logic [31:0] first_bad;
  endclass

  typedef struct {
    write_tag_t tag;
    logic error;
    longint unsigned at;
  } done_item_t;

  typedef struct {
    job_item job;
    write_tag_t tag;
    logic error;
    longint unsigned at;
  } record_done_t;

  typedef struct {
    job_item job;
    bag_item item;
    logic error;
    longint unsigned at;
  } grad_item_t;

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
  queue_cfg_t [MaxQueues-1:0] queue_cfg;
  logic [NumPorts-1:0] vec_run_valid;
  write_run_t [NumPorts-1:0] vec_run;
  logic [NumPorts-1:0] vec_run_ready;
  logic [NumPorts-1:0] vec_beat_valid;
  write_beat_t [NumPorts-1:0] vec_beat;
  logic [NumPorts-1:0] vec_beat_ready;
  logic [NumPorts-1:0] vec_done_valid;
  write_done_t [NumPorts-1:0] vec_done;
  logic [NumPorts-1:0] rec_run_valid;
  write_run_t [NumPorts-1:0] rec_run;
  logic [NumPorts-1:0] rec_run_ready;
  logic [NumPorts-1:0] rec_beat_valid;
  write_beat_t [NumPorts-1:0] rec_beat;
  logic [NumPorts-1:0] rec_beat_ready;
  logic [NumPorts-1:0] rec_done_valid;
  write_done_t [NumPorts-1:0] rec_done;
  logic grad_valid;
  grad_vec_t grad;
  logic grad_ready;
  logic grad_beat_valid;
  acc_beat_t grad_beat;
  logic grad_beat_ready;
  logic grad_done_valid;
  grad_done_t grad_done;
  logic credit_valid;
  opt_credit_t credit;

  mrb_out #(
      .Cfg  (Cfg),
      .Train(1'b1)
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
      .stream_beat_event  (stream_beat_event),
      .queue_cfg          (queue_cfg),
      .vec_run_valid      (vec_run_valid),
      .vec_run            (vec_run),
      .vec_run_ready      (vec_run_ready),
      .vec_beat_valid     (vec_beat_valid),
      .vec_beat           (vec_beat),
      .vec_beat_ready     (vec_beat_ready),
      .vec_done_valid     (vec_done_valid),
      .vec_done           (vec_done),
      .rec_run_valid      (rec_run_valid),
      .rec_run            (rec_run),
      .rec_run_ready      (rec_run_ready),
      .rec_beat_valid     (rec_beat_valid),
      .rec_beat           (rec_beat),
      .rec_beat_ready     (rec_beat_ready),
      .rec_done_valid     (rec_done_valid),
      .rec_done           (rec_done),
      .grad_valid         (grad_valid),
      .grad               (grad),
      .grad_ready         (grad_ready),
      .grad_beat_valid    (grad_beat_valid),
      .grad_beat          (grad_beat),
      .grad_beat_ready    (grad_beat_ready),
      .grad_done_valid    (grad_done_valid),
      .grad_done          (grad_done),
      .credit_valid       (credit_valid),
      .credit             (credit)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  bag_item slots[NumPorts][MaxSlotsPerPipe];
  bag_item by_addr[addr_t];
  bag_item waiting[$];
  bag_item draining[NumPorts][$];
  int drain_beat[NumPorts];
  job_item jobs[Queues][$];
  job_item open_job[Queues];
  job_done_t expected_done[Queues][$];

  // write port model
  bag_item run_item[NumPorts];
  write_tag_t run_tag[NumPorts];
  int run_beat[NumPorts];
  bag_item tag_item[NumPorts][256];
  done_item_t vec_dones[NumPorts][$];
  bit record_open;
  job_item record_job;
  record_done_t rec_dones[$];

  // optimizer model, whose space is given back with each done pulse
  localparam int unsigned OptTickets = Cfg.optim_rows;
  // the rings hold half and a quarter of the optimizer beats, in blocks of four beats
  localparam int unsigned OptGradBlocks = Cfg.optim_beats / 2 / 4;
  localparam int unsigned OptRowBlocks = Cfg.optim_beats / 4 / 4;
  // kept for queues with no segment in the optimizer, the blocks of an FP32 row of dimension 512
  localparam int unsigned KeptGradBlocks = 8;
  localparam int unsigned KeptRowBlocks = 8;
  bag_item grad_item;
  int grad_beat_count;
  grad_item_t grad_dones[$];
  int opt_tickets;
  int opt_grad_blocks;
  int opt_row_blocks[NumPorts];
  int optim_segments[Queues];
  bit hold_dones;
  int withheld_queue;
  int directed_queue;
  int directed_bags;
  int directed_dim;
  longint unsigned last_header;
  int held_phases;
  int vectors_past_waiting;

  int unsigned seed;
  longint unsigned cycle;
  longint unsigned last_progress;
  int jobs_started;
  int jobs_done;
  int vectors;
  int gradients;
  int write_errors;
  int record_errors;
  int job_number[Queues];
  int bag_counter;
  bit generate_on;
  int ready_percent;
  job_end_t end_queue[$];
  int ends_pending;

  function automatic void fail(input string reason);
    $display("FAIL tb_mrb_out_train: %s", reason);
    $fatal(1);
  endfunction

  // gradient ring and row ring blocks of a gradient bag, the row in the table's format
  function automatic int grad_blocks_of(input bag_item item);
    return ((item.dim + 15) / 16 + 3) / 4;
  endfunction

  function automatic int row_blocks_of(input bag_item item);
    return ((item.dim * (item.out_fmt == OutFp32 ? 4 : 2) + 63) / 64 + 3) / 4;
  endfunction

  // A finished gradient bag that the optimizer has no room for, or whose queue has segments in
  // the optimizer and would take the space kept for idle queues.
  function automatic bit grad_waiting();
    int idle;
    idle = 0;
    foreach (optim_segments[q]) if (optim_segments[q] == 0) idle++;
    foreach (slots[p, s]) begin
      bag_item item;
      bit busy;
      item = slots[p][s];
      if (item == null || !item.grad || !item.done_sent || item.headed) continue;
      busy = optim_segments[item.queue_id] != 0;
      if (opt_tickets == OptTickets || opt_grad_blocks + grad_blocks_of(item) > OptGradBlocks ||
          opt_row_blocks[item.pipe] + row_blocks_of(item) > OptRowBlocks)
        return 1'b1;
      if (busy && (int'(OptTickets) - opt_tickets - 1 < idle || idle != 0 &&
          (int'(OptGradBlocks) - opt_grad_blocks - grad_blocks_of(item) < int'(KeptGradBlocks) ||
           int'(OptRowBlocks) - opt_row_blocks[item.pipe] - row_blocks_of(item) < int'(KeptRowBlocks))))
        return 1'b1;
    end
    return 1'b0;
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

  function automatic logic [31:0] lower(input logic [31:0] a, input logic [31:0] b);
    return a < b ? a : b;
  endfunction

  // memory image of one converted vector
  function automatic void build_image(input bag_item item);
    logic [31:0] scale;
    int width;
    scale = 32'h3f80_0000;
    if (item.mode == PoolMean) scale = item.rows == 0 ? '0 : real_to_fp32(1.0 / real'(item.rows));
    width = item.out_fmt == OutFp32 ? 4 : 2;
    item.bytes = item.dim * width;
    item.beats = (item.bytes + 63) / 64;
    item.image = new[item.beats * 64];
    foreach (item.image[i]) item.image[i] = '0;
    for (int e = 0; e < item.dim; e++) begin
      logic [31:0] scaled;
      logic [15:0] half;
      scaled = fp32_mul(item.value[e], scale);
      case (item.out_fmt)
        OutFp32: for (int k = 0; k < 4; k++) item.image[4*e+k] = scaled[8*k+:8];
        OutBf16: begin
          half = real_to_bf16(fp32_to_real(scaled));
          item.image[2*e] = half[7:0];
          item.image[2*e+1] = half[15:8];
        end
        default: begin
          half = real_to_fp16(fp32_to_real(scaled));
          item.image[2*e] = half[7:0];
          item.image[2*e+1] = half[15:8];
        end
      endcase
    end
  endfunction

  // the record the specification gives for a finished job
  function automatic cpl_record_t expected_record(input job_item job);
    cpl_record_t record;
    record = '0;
    record.tag = job.tag;
    record.error = job.fetch_error != ErrNone ? job.fetch_error : job.row_error ? ErrRowRead :
        job.optim_error ? ErrOptimMem : job.write_error ? ErrOutWrite : ErrNone;
    record.queue_id = job.queue_id;
    record.op = job.op;
    record.ring_index = 32'(job.ring_index);
    record.first_bad_bag = lower(job.fetch_bad, job.first_bad);
    record.bags_done = 32'(job.bags);
    record.version = 32'(job.queue_id) + 32'd7;
    return record;
  endfunction

  function automatic addr_t record_address(input job_item job);
    int unsigned entries;
    entries = 1 << queue_cfg[job.queue_id].ring_log2;
    return queue_cfg[job.queue_id].cpl_base + addr_t'(64 * (int'(job.ring_index) % entries));
  endfunction

  function automatic void bag_failed(input job_item job, input bag_idx_t index);
    job.first_bad = lower(job.first_bad, 32'(index));
  endfunction

  function automatic job_item find_job(input queue_t queue_id, input int number);
    foreach (jobs[queue_id][k]) if (jobs[queue_id][k].number == number) return jobs[queue_id][k];
    fail($sformatf("no job %0d on queue %0d", number, queue_id));
    return null;
  endfunction

  function automatic void clear_state();
    foreach (slots[p, s]) slots[p][s] = null;
    by_addr.delete();
    waiting.delete();
    foreach (draining[p]) begin
      draining[p].delete();
      drain_beat[p] = 0;
      run_item[p] = null;
      vec_dones[p].delete();
    end
    foreach (jobs[q]) begin
      jobs[q].delete();
      expected_done[q].delete();
      open_job[q] = null;
    end
    record_open = 1'b0;
    rec_dones.delete();
    grad_item = null;
    grad_dones.delete();
    opt_tickets = 0;
    opt_grad_blocks = 0;
    foreach (opt_row_blocks[p]) opt_row_blocks[p] = 0;
    foreach (optim_segments[q]) optim_segments[q] = 0;
    end_queue.delete();
    ends_pending = 0;
  endfunction

  // dispatch, pool, write port and optimizer models
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bag_valid       <= 1'b0;
      bag             <= '0;
      job_end_valid   <= 1'b0;
      job_end         <= '0;
      done_valid      <= '0;
      done            <= '0;
      drain_ready     <= '0;
      acc_valid       <= '0;
      acc             <= '0;
      stream_rsp      <= '0;
      vec_run_ready   <= '0;
      vec_beat_ready  <= '0;
      vec_done_valid  <= '0;
      vec_done        <= '0;
      rec_run_ready   <= '0;
      rec_beat_ready  <= '0;
      rec_done_valid  <= '0;
      rec_done        <= '0;
      grad_ready      <= 1'b0;
      grad_beat_ready <= 1'b0;
      grad_done_valid <= 1'b0;
      grad_done       <= '0;
      credit_valid    <= 1'b0;
      credit          <= '0;
      clear_state();
    end else begin
      cycle <= cycle + 1;
      bag_valid <= 1'b0;
      done_valid <= '0;
      vec_done_valid <= '0;
      rec_done_valid <= '0;
      grad_done_valid <= 1'b0;
      credit_valid <= 1'b0;

      if (stream_req.tvalid) fail("stream beat in the training variant");
      if (rec_run_valid[1] || rec_beat_valid[1]) fail("record on port 1");

      // vector runs and beats
      for (int p = 0; p < NumPorts; p++) begin
        if (vec_run_valid[p] && vec_run_ready[p]) begin
          bag_item item;
          if (run_item[p] != null) fail("vector run while a run is open");
          if (!by_addr.exists(vec_run[p].addr))
            fail($sformatf("vector run to unknown address %h", vec_run[p].addr));
          item = by_addr[vec_run[p].addr];
          by_addr.delete(vec_run[p].addr);
          if (item.pipe != 1'(p)) fail("vector run on the wrong port");
          if (int'(vec_run[p].beats) != item.beats)
            fail($sformatf("bag %0d run of %0d beats, want %0d", item.index, vec_run[p].beats,
                           item.beats));
          if (tag_item[p][vec_run[p].tag] != null) fail("write tag in use");
          tag_item[p][vec_run[p].tag] = item;
          run_item[p] = item;
          run_tag[p] = vec_run[p].tag;
          run_beat[p] = 0;
        end
        if (vec_beat_valid[p] && run_item[p] == null) fail("vector beat before its run");
        if (vec_beat_valid[p] && vec_beat_ready[p]) begin
          bag_item item;
          item = run_item[p];
          for (int k = 0; k < 64; k++) begin
            bit enabled;
            enabled = 64 * run_beat[p] + k < item.bytes;
            if (vec_beat[p].strb[k] !== enabled)
              fail($sformatf("bag %0d beat %0d strobe %h", item.index, run_beat[p],
                             vec_beat[p].strb));
            if (enabled && !item.error && vec_beat[p].data[8*k+:8] !== item.image[64*run_beat[p]+k])
              fail($sformatf("bag %0d byte %0d: %h, want %h", item.index, 64 * run_beat[p] + k,
                             vec_beat[p].data[8*k+:8], item.image[64*run_beat[p]+k]));
          end
          if (vec_beat[p].last !== (run_beat[p] == item.beats - 1)) fail("vector beat last");
          run_beat[p]++;
          if (vec_beat[p].last) begin
            done_item_t pending_done;
            item.taken = 1'b1;
            pending_done.tag = run_tag[p];
            pending_done.error = $urandom % 16 == 0;
            pending_done.at = cycle + 1 + $urandom % 40;
            vec_dones[p].push_back(pending_done);
            run_item[p] = null;
            vectors++;
            if (grad_waiting()) vectors_past_waiting++;
            last_progress = cycle;
          end
        end
        vec_run_ready[p]  <= $urandom % 100 < ready_percent;
        vec_beat_ready[p] <= $urandom % 100 < ready_percent;

        // write responses in any order
        if (vec_dones[p].size() != 0) begin
          int pick;
          pick = $urandom % vec_dones[p].size();
          if (cycle >= vec_dones[p][pick].at) begin
            bag_item item;
            job_item job;
            item = tag_item[p][vec_dones[p][pick].tag];
            job = find_job(item.queue_id, item.job);
            tag_item[p][vec_dones[p][pick].tag] = null;
            vec_done_valid[p] <= 1'b1;
            vec_done[p].tag   <= vec_dones[p][pick].tag;
            vec_done[p].error <= vec_dones[p][pick].error;
            if (vec_dones[p][pick].error) begin
              job.write_error = 1'b1;
              bag_failed(job, item.index);
              write_errors++;
            end
            job.owed--;
            vec_dones[p].delete(pick);
          end
        end
      end

      // records: address, content, job order, and nothing of the job still owed
      if (rec_run_valid[0] && rec_run_ready[0]) begin
        job_item job;
        job = null;
        if (record_open) fail("record run while a record is open");
        for (int q = 0; q < Queues; q++) begin
          if (jobs[q].size() != 0 && jobs[q][0].ended && !jobs[q][0].recorded &&
              rec_run[0].addr == record_address(jobs[q][0]))
            job = jobs[q][0];
        end
        if (job == null) fail($sformatf("record run to %h matches no oldest job", rec_run[0].addr));
        if (job.owed != 0)
          fail($sformatf("record of queue %0d job %0d with %0d writes or rows owed", job.queue_id,
                         job.number, job.owed));
        if (rec_run[0].beats != beat_count_t'(1)) fail("record run length");
        record_open = 1'b1;
        record_job  = job;
      end
      if (rec_beat_valid[0] && !record_open) fail("record beat before its run");
      if (rec_beat_valid[0] && rec_beat_ready[0]) begin
        record_done_t pending_done;
        data_t want;
        want = cpl_record_encode(expected_record(record_job));
        if (rec_beat[0].data !== want || rec_beat[0].strb !== '1 || !rec_beat[0].last)
          fail($sformatf("queue %0d record %h, want %h", record_job.queue_id, rec_beat[0].data,
                         want));
        record_job.recorded = 1'b1;
        pending_done.job = record_job;
        pending_done.tag = rec_run[0].tag;
        pending_done.error = $urandom % 12 == 0;
        pending_done.at = cycle + 1 + $urandom % 40;
        rec_dones.push_back(pending_done);
        record_open = 1'b0;
        last_progress = cycle;
      end
      rec_run_ready[0]  <= $urandom % 100 < ready_percent;
      rec_beat_ready[0] <= $urandom % 100 < ready_percent;
      if (rec_dones.size() != 0) begin
        int pick;
        pick = $urandom % rec_dones.size();
        if (cycle >= rec_dones[pick].at) begin
          job_item job;
          job_done_t want;
          cpl_record_t record;
          job = rec_dones[pick].job;
          if (jobs[job.queue_id][0] != job) fail("record done out of job order");
          record = expected_record(job);
          want.queue_id = job.queue_id;
          want.tag = job.tag;
          want.error = record.error;
          want.first_bad_bag = record.first_bad_bag;
          if (rec_dones[pick].error && record.error == ErrNone) begin
            want.error = ErrOutWrite;
            want.first_bad_bag = NoBadBag;
          end
          if (rec_dones[pick].error) record_errors++;
          expected_done[job.queue_id].push_back(want);
          void'(jobs[job.queue_id].pop_front());
          rec_done_valid[0] <= 1'b1;
          rec_done[0].tag   <= rec_dones[pick].tag;
          rec_done[0].error <= rec_dones[pick].error;
          rec_dones.delete(pick);
        end
      end
      if (job_done_valid) begin
        job_done_t want;
        if (expected_done[job_done.queue_id].size() == 0) fail("unexpected job done");
        want = expected_done[job_done.queue_id].pop_front();
        if (job_done != want) fail($sformatf("job done %p, want %p", job_done, want));
        jobs_done++;
      end

      // optimizer model: header, beats, then a done pulse some time later
      if (grad_valid && grad_ready) begin
        if (grad_item != null) fail("gradient header inside a gradient");
        grad_item = slots[grad.pipe][grad.slot];
        if (grad_item == null || !grad_item.grad) fail("gradient header of a lookup bag");
        if (grad.error !== grad_item.error) fail("gradient header error");
        if (opt_tickets == OptTickets || opt_grad_blocks + grad_blocks_of(grad_item) > OptGradBlocks ||
            opt_row_blocks[grad_item.pipe] + row_blocks_of(grad_item) > OptRowBlocks)
          fail($sformatf("gradient header beyond the optimizer's space: %0d tickets, %0d gradient beats, %0d row beats on port %0d in use",
                         opt_tickets, opt_grad_blocks, opt_row_blocks[grad_item.pipe], grad_item.pipe));
        opt_tickets++;
        opt_grad_blocks += grad_blocks_of(grad_item);
        opt_row_blocks[grad_item.pipe] += row_blocks_of(grad_item);
        optim_segments[grad_item.queue_id]++;
        grad_item.headed = 1'b1;
        grad_beat_count = 0;
        last_header = cycle;
      end
      if (grad_beat_valid && grad_item == null) fail("gradient beat before its header");
      if (grad_beat_valid && grad_beat_ready) begin
        grad_item_t pending_grad;
        for (int lane = 0; lane < 16; lane++) begin
          int e;
          e = 16 * grad_beat_count + lane;
          if (e < grad_item.dim && grad_beat.data[32*lane+:32] !== grad_item.value[e])
            fail($sformatf("gradient bag %0d element %0d", grad_item.index, e));
        end
        grad_beat_count++;
        if (grad_beat.last !== (grad_beat_count == (grad_item.dim + 15) / 16))
          fail("gradient beat last");
        if (grad_beat.last) begin
          grad_item.taken = 1'b1;
          pending_grad.job = find_job(grad_item.queue_id, grad_item.job);
          pending_grad.item = grad_item;
          pending_grad.error = grad_item.error || $urandom % 12 == 0;
          pending_grad.at = cycle + 1 + $urandom % 60;
          grad_dones.push_back(pending_grad);
          grad_item = null;
          gradients++;
          last_progress = cycle;
        end
      end
      grad_ready <= $urandom % 100 < ready_percent;
      grad_beat_ready <= $urandom % 100 < ready_percent;
      if (grad_dones.size() != 0 && !hold_dones) begin
        int pick;
        pick = $urandom % grad_dones.size();
        if (cycle >= grad_dones[pick].at && int'(grad_dones[pick].item.queue_id) != withheld_queue) begin
          job_item job;
          bag_item item;
          job = grad_dones[pick].job;
          item = grad_dones[pick].item;
          opt_tickets--;
          opt_grad_blocks -= grad_blocks_of(item);
          opt_row_blocks[item.pipe] -= row_blocks_of(item);
          optim_segments[item.queue_id]--;
          credit_valid <= 1'b1;
          credit <= '0;
          credit.tickets <= 2'd1;
          credit.grad <= credit_blocks_t'(grad_blocks_of(item));
          credit.row[item.pipe] <= credit_blocks_t'(row_blocks_of(item));
          grad_done_valid <= 1'b1;
          grad_done.queue_id <= job.queue_id;
          grad_done.job <= job_id_t'(job.number);
          grad_done.bag <= grad_dones[pick].item.index;
          grad_done.error <= grad_dones[pick].error;
          if (grad_dones[pick].error) begin
            if (!grad_dones[pick].item.error) job.optim_error = 1'b1;
            bag_failed(job, grad_dones[pick].item.index);
          end
          job.owed--;
          grad_dones.delete(pick);
        end
      end

      // slot frees: a vector after its last write beat, a gradient after its last beat
      for (int lane = 0; lane < NumPorts; lane++) begin
        if (slot_free_valid[lane]) begin
          bag_item item;
          item = slots[slot_free[lane].pipe][slot_free[lane].slot];
          if (item == null || slot_free[lane].queue_id != item.queue_id)
            fail("slot free of an unknown slot");
          if (!item.taken) fail($sformatf("slot of bag %0d freed before its data left", item.index));
          if (!item.grad && (!count_release_valid[lane] || count_release_idx[lane] != item.count_idx))
            fail("count release of a vector");
          if (item.grad && count_release_valid[lane]) fail("count release of a gradient bag");
          slots[slot_free[lane].pipe][slot_free[lane].slot] = null;
        end else if (count_release_valid[lane]) begin
          fail("count release without slot free");
        end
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
        if (draining[p].size() != 0 && (!acc_valid[p] || acc_ready[p]) && $urandom % 4 != 0 &&
            drain_beat[p] < (draining[p][0].dim + 15) / 16) begin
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
        drain_ready[p] <= draining[p].size() == 0 && $urandom % 3 != 0;
      end
      begin
        bit done_now[NumPorts];
        int index;
        foreach (done_now[p]) done_now[p] = 1'b0;
        index = 0;
        while (index < waiting.size()) begin
          bag_item item;
          item = waiting[index];
          if (cycle >= item.done_at && !done_now[item.pipe]) begin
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

      // dispatch
      if ((generate_on || directed_queue >= 0) && $urandom % 3 == 0) begin
        queue_t queue_id;
        bit directed;
        directed = directed_queue >= 0;
        queue_id = directed ? queue_t'(directed_queue) : queue_t'($urandom % Queues);
        if (open_job[queue_id] == null && (directed ? directed_bags != 0 : jobs_started < TargetJobs) &&
            ends_pending == 0 && jobs[queue_id].size() < 2) begin
          job_item job;
          job = new();
          job.queue_id = queue_id;
          job.number = job_number[queue_id]++;
          job.op = directed || $urandom % 3 == 0 ? OpGrad : OpLookup;
          job.tag = $urandom;
          job.ring_index = ring_idx_t'($urandom);
          job.bags = directed ? directed_bags : $urandom % 5 == 0 ? 0 : random_range(1, 10);
          if (directed) directed_bags = 0;
          job.fetch_error = !directed && $urandom % 10 == 0 ? ErrIndexRange : ErrNone;
          job.fetch_bad = job.fetch_error != ErrNone ? 32'(random_range(0, 8)) : NoBadBag;
          job.first_bad = NoBadBag;
          open_job[queue_id] = job;
          jobs[queue_id].push_back(job);
          jobs_started++;
        end
        if (open_job[queue_id] != null && ends_pending == 0) begin
          job_item job;
          job = open_job[queue_id];
          if (job.dispatched == job.bags) begin
            job_end_t ending;
            ending = '0;
            ending.queue_id = queue_id;
            ending.job = job_id_t'(job.number);
            ending.op = job.op;
            ending.tag = job.tag;
            ending.ring_index = job.ring_index;
            ending.bags = bag_count_t'(job.bags);
            ending.error = job.fetch_error;
            ending.first_bad_bag = job.fetch_bad;
            ending.version = 32'(queue_id) + 32'd7;
            ending.output_addr = OutputBase;
            end_queue.push_back(ending);
            ends_pending++;
            job.ended = 1'b1;
            open_job[queue_id] = null;
          end else begin
            int   free [$];
            logic pipe;
            pipe = 1'($urandom);
            free.delete();
            for (int s = 0; s < MaxSlotsPerPipe; s++) if (slots[pipe][s] == null) free.push_back(s);
            if (free.size() != 0) begin
              bag_item item;
              item = new();
              item.pipe = pipe;
              item.slot = slot_t'(free[$urandom%free.size()]);
              item.queue_id = queue_id;
              item.job = job.number;
              item.index = bag_idx_t'(job.dispatched);
              item.grad = job.op == OpGrad;
              item.mode = item.grad ? pool_mode_e'(random_range(0, 1) == 0 ? PoolSum : PoolMean) :
                  pool_mode_e'($urandom % 4);
              item.out_fmt = out_fmt_e'($urandom % 3);
              item.dim = 8 * random_range(1, $urandom % 4 == 0 ? 64 : 12);
              if (directed && directed_dim != 0) begin
                item.out_fmt = OutFp32;
                item.dim = directed_dim;
              end
              item.rows = $urandom % 4 == 0 ? random_range(0, 3) : random_range(1, 70000) % 65536;
              item.error = $urandom % 20 == 0;
              item.count_idx = count_idx_t'($urandom);
              item.done_at = cycle + 2 + $urandom % 60;
              item.addr = OutputBase + addr_t'(bag_counter++) * 2048;
              for (int e = 0; e < MaxDim; e++) item.value[e] = random_value();
              if (!item.grad) begin
                build_image(item);
                by_addr[item.addr] = item;
              end
              slots[pipe][item.slot] = item;
              waiting.push_back(item);
              if (item.error) begin
                job.row_error = 1'b1;
                bag_failed(job, item.index);
              end
              job.owed++;
              job.dispatched++;
              bag_valid <= 1'b1;
              bag <= '0;
              bag.queue_id <= queue_id;
              bag.pipe <= pipe;
              bag.slot <= item.slot;
              bag.job <= job_id_t'(job.number);
              bag.bag <= item.index;
              bag.pool <= item.mode;
              bag.out_fmt <= item.out_fmt;
              bag.dim <= dim_t'(item.dim);
              bag.count_idx <= item.count_idx;
              bag.grad <= item.grad;
              bag.target_addr <= item.addr;
            end
          end
        end
      end

      if (cycle - last_progress > WatchdogCycles) fail("no progress");
    end
  end

  function automatic int pending();
    int count;
    count = waiting.size() + ends_pending;
    foreach (jobs[q]) count += jobs[q].size() + expected_done[q].size();
    return count;
  endfunction

  `include "mrb_out_room_check.svh"

  function automatic int free_tickets();
    return OptTickets - opt_tickets;
  endfunction

  function automatic int free_grad_blocks();
    return OptGradBlocks - opt_grad_blocks;
  endfunction

  function automatic int free_row_blocks(input int pipe);
    return OptRowBlocks - opt_row_blocks[pipe];
  endfunction

  task automatic run_directed_job(input int queue_id, input int bags);
    directed_bags = bags;
    directed_queue = queue_id;
    while (directed_bags != 0 || open_job[queue_id] != null) @(posedge clk);
    directed_queue = -1;
  endtask

  // Queue 0's rows never finish, as rows held behind host locks would not. Queue 0 must stop at
  // the space kept for the three idle queues, and queue 1's gradient bags must still be sent. A
  // dimension of zero takes the bags' shapes at random, any other gives FP32 rows of that size.
  task automatic stuck_queue_case(input int dim);
    bag_item head;
    int sent;
    int idle_queues;
    int gradients_before;
    longint unsigned start;

    idle_queues = Queues - 1;
    directed_dim = dim;
    withheld_queue = 0;
    run_directed_job(0, 16);

    // wait until every bag of queue 0 is pooled and no header has come for a while
    do begin
      @(posedge clk);
      head = null;
      foreach (slots[p, s]) begin
        bag_item item;
        item = slots[p][s];
        if (item != null && item.queue_id == 0 && !item.done_sent) head = item;
      end
    end while (head != null || cycle - last_header < 500);

    // the oldest bag of queue 0 still in its slot heads the queue
    head = null;
    foreach (slots[p, s]) begin
      bag_item item;
      item = slots[p][s];
      if (item != null && item.queue_id == 0 && !item.headed && (head == null || item.index < head.index))
        head = item;
    end
    sent = opt_tickets;
    $display("stuck queue, dimension %0d: %0d segments sent, %0d tickets, %0d gradient blocks, %0d and %0d row blocks free",
             dim, sent, free_tickets(), free_grad_blocks(), free_row_blocks(0), free_row_blocks(1));
    if (head == null) fail("queue 0 sent every bag of its job, so it never reached the kept space");
    if (sent == 0) fail("queue 0 sent no segment");
    if (free_tickets() < idle_queues || free_grad_blocks() < int'(KeptGradBlocks) ||
        free_row_blocks(0) < int'(KeptRowBlocks) || free_row_blocks(1) < int'(KeptRowBlocks))
      fail("queue 0 with segments in the optimizer took space kept for the idle queues");
    if (free_tickets() - 1 >= idle_queues &&
        free_grad_blocks() - grad_blocks_of(head) >= int'(KeptGradBlocks) &&
        free_row_blocks(head.pipe) - row_blocks_of(head) >= int'(KeptRowBlocks))
      fail($sformatf("queue 0 holds back bag %0d although it leaves the kept space", head.index));

    // another queue's gradient bags are sent and finish while queue 0 waits
    gradients_before = gradients;
    start = cycle;
    run_directed_job(1, 8);
    while (jobs[1].size() != 0 || expected_done[1].size() != 0) begin
      @(posedge clk);
      if (cycle - start > 10000)
        fail($sformatf("queue 1 sent %0d of 8 gradient bags while queue 0 held its optimizer space",
                       gradients - gradients_before));
    end
    if (gradients - gradients_before != 8) fail("gradient bags of queue 1 missing");
    if (opt_tickets != sent) fail("queue 0 sent a segment while queue 1 had one in the optimizer");

    withheld_queue = -1;
    directed_dim = 0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int q = 0; q < MaxQueues; q++) begin
      queue_cfg[q] = '0;
      queue_cfg[q].ring_log2 = 4'(random_range(0, 15));
      queue_cfg[q].cpl_base = {12'h3c0 + 12'(q), 36'h0} | (addr_t'($urandom) << 6 & 48'hf_ffff_ffc0);
    end
    rst_n = 1'b0;
    cycle = 0;
    last_progress = 0;
    generate_on = 1'b0;
    ready_percent = 70;
    foreach (job_number[q]) job_number[q] = random_range(0, 255);
    withheld_queue = -1;
    directed_queue = -1;
    directed_bags = 0;
    directed_dim = 0;
    last_header = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    generate_on = 1'b1;

    // The optimizer model holds its done pulses, and with them its space, as a row held behind a
    // host lock would. Gradient bags then wait for space while the vectors of other queues leave.
    hold_dones = 1'b0;
    held_phases = 0;
    vectors_past_waiting = 0;
    for (int phase = 0; phase < 2; phase++) begin
      while (jobs_started < TargetJobs * (phase + 1) / 5) @(posedge clk);
      hold_dones = 1'b1;
      repeat (4000) @(posedge clk);
      $display("hold %0d: %0d tickets, %0d gradient beats, %0d and %0d row beats in use, waiting %0d, vectors %0d, jobs %0d",
               phase, opt_tickets, opt_grad_blocks, opt_row_blocks[0], opt_row_blocks[1], grad_waiting(),
               vectors, jobs_started);
      hold_dones = 1'b0;
      held_phases++;
    end
    while (jobs_started < TargetJobs / 2) @(posedge clk);
    ready_percent = 30;
    while (jobs_started < TargetJobs) @(posedge clk);

    // let every job end
    while (pending() != 0) @(posedge clk);
    generate_on = 1'b0;
    repeat (50) @(posedge clk);

    stuck_queue_case(0);
    while (pending() != 0) @(posedge clk);
    stuck_queue_case(MaxDim);
    while (pending() != 0) @(posedge clk);
    repeat (50) @(posedge clk);
    foreach (slots[p, s]) if (slots[p][s] != null) fail("slot never freed");
    if (opt_tickets != 0 || opt_grad_blocks != 0) fail("optimizer space still in use at the end");
    if (vectors_past_waiting == 0) fail("no vector left while a gradient bag waited for optimizer space");
    if (write_errors == 0 || record_errors == 0) fail("no write errors were exercised");
    $display("jobs %0d, vectors %0d, gradients %0d, write errors %0d, record errors %0d, vectors past a gradient bag waiting for space %0d",
             jobs_done, vectors, gradients, write_errors, record_errors, vectors_past_waiting);
    $display("PASS tb_mrb_out_train");
    $finish;
  end

endmodule

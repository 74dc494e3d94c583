module tb_mrb_fetch;

  import mrb_pkg::*;

  localparam mrb_cfg_t TbCfg = '{
      num_tables: 8,
      num_queues: 16,
      read_ids: 256,
      max_burst_beats: 4,
      slots_per_pipe: 8,
      queue_slot_cap: 16,
      window_rows: 6,
      window_beats: 16,
      dedup_entries: 8,
      cache_sets: 16,
      cache_ways: 2,
      cache_banks: 2,
      mshrs: 8,
      miss_filter: 4,
      row_locks: 8,
      hold_entries: 16,
      count_entries: 24,
      index_chunks: 32,
      input_fifo_beats: 4,
      write_ids: 64,
      optim_rows: 128,
      optim_beats: 1024
  };
  localparam int Slots = TbCfg.slots_per_pipe;
  localparam int RingLog2 = 3;
  localparam int Watchdog = 20000;
  localparam logic [47:0] RingArea = 48'h0000_1000_0000;
  localparam logic [47:0] HeapArea = 48'h0000_2000_0000;
  // rows of a slot that mrb_fetch may still issue after its park pulse: those behind its eight
  // output credits and the one in its issue register
  localparam int ParkedIssueLimit = 9;
  localparam int StreamJobs = 40;
  localparam int StreamLatency = 100;
  localparam int PrefetchJobs = 200;
  localparam int PrefetchLatency = 400;
  localparam int RateBags = 1000;
  localparam int RateLatency = 10;
  localparam int LongSegmentRows = 70000;
  // Segment entries are ordered, so on a table whose rows fill the reorder window one entry is in
  // flight at a time, at about 32 cycles an entry.
  localparam longint LongSegmentLimit = 4000000;
  localparam longint MaxSegmentRows = (longint'(1) << EntryCountWidth) - 1;

  typedef enum int {
    FaultNone,
    FaultAbort,
    FaultIndexRead,
    FaultWeightRead,
    FaultOffsetRead,
    FaultBadOffsets,
    FaultDescRead,
    FaultBadFields,
    FaultBadTable,
    FaultShape,
    FaultHuge,
    FaultRowsRead,
    FaultQuant
  } fault_e;

  class job_c;
    int queue_id;
    int table_id;
    logic [3:0] op;
    pool_mode_e pool;
    order_e order;
    logic [1:0] oor;
    logic idx64;
    logic off64;
    logic [1:0] out_fmt;
    logic [31:0] num_bags;
    logic [31:0] tag;
    logic [47:0] offsets_addr;
    logic [47:0] indices_addr;
    logic [47:0] weights_addr;
    longint offsets[];
    longint indices[];
    logic [31:0] weights[];
    // gradient job
    bit grad;
    bit shape_fmt;
    bit shape_invalid;
    logic [47:0] output_addr;
    logic [47:0] grads_addr;
    logic [47:0] rows_addr;
    logic [47:0] state_addr;
    logic [31:0] learning_rate;
    logic [31:0] epsilon;
    logic [31:0] seed;
    logic optimizer;
    longint seg_rows[];
    fault_e fault;
    logic [47:0] fault_beat;
    int shape_bag;
    // expected outcome
    err_code_e exp_error;
    logic [31:0] exp_first_bad;
    int exp_bags_min;
    int exp_bags_max;
    // progress
    int ring_index;
    int bags_seen;
    int job_dim;
    logic [31:0] first_version;
    logic [7:0] job_id;
  endclass

  class bag_c;
    job_c job;
    int bag;
    int rows;
    int accounted;
    bit done[];
    bit arrived[];
    bit reserved[];
    int head;
    int sent_head;
    int low;
    logic [31:0] version;
    tbl_desc_t desc;
    bit poisoned_ok;
    bit skip_all;
  endclass

  typedef struct {
    logic [47:0] addr;
    int beats;
    logic [9:0] tag;
    int next;
    longint ready_at;
  } aux_pending_t;

  logic clk;
  logic rst_n;

  queue_cfg_t [MaxQueues-1:0] queue_cfg;
  ring_idx_t [MaxQueues-1:0] queue_consumer;
  logic [MaxQueues-1:0] job_pending;
  logic job_take_valid;
  queue_t job_take_queue;
  logic [MaxQueues-1:0] offer_valid;
  bag_offer_t [MaxQueues-1:0] offer;
  logic grant_valid;
  dispatch_grant_t grant;
  logic grant_ready;
  table_t snap_table;
  tbl_snapshot_t snap;
  logic snap_usable;
  logic snap_take;
  logic bag_valid;
  bag_ctx_t bag;
  logic job_end_valid;
  job_end_t job_end;
  logic job_end_ready;
  logic [MaxQueues-1:0] job_end_room;
  logic [NumPorts-1:0] aux_req_valid;
  aux_req_t [NumPorts-1:0] aux_req;
  logic [NumPorts-1:0] aux_req_ready;
  logic [NumPorts-1:0] aux_beat_valid;
  aux_beat_t [NumPorts-1:0] aux_beat;
  logic [NumPorts-1:0] issue_valid;
  row_req_t [NumPorts-1:0] issue;
  logic [NumPorts-1:0] issue_ready;
  logic [NumPorts-1:0] retire_valid;
  row_retire_t [NumPorts-1:0] retire;
  logic [NumPorts-1:0] retire_ready;
  logic [NumPorts-1:0] park_valid;
  slot_t [NumPorts-1:0] park_slot;
  logic [NumPorts-1:0] unpark_valid;
  slot_t [NumPorts-1:0] unpark_slot;
  logic [NumPorts-1:0] head_valid;
  head_update_t [NumPorts-1:0] head;
  logic [NumPorts-1:0] window_release_valid;
  beat_count_t [NumPorts-1:0] window_release_beats;

  mrb_fetch #(
      .Cfg  (TbCfg),
      .Train(1'b1)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .queue_cfg           (queue_cfg),
      .queue_consumer      (queue_consumer),
      .job_pending         (job_pending),
      .job_take_valid      (job_take_valid),
      .job_take_queue      (job_take_queue),
      .offer_valid         (offer_valid),
      .offer               (offer),
      .grant_valid         (grant_valid),
      .grant               (grant),
      .grant_ready         (grant_ready),
      .snap_table          (snap_table),
      .snap                (snap),
      .snap_usable         (snap_usable),
      .snap_take           (snap_take),
      .bag_valid           (bag_valid),
      .bag                 (bag),
      .job_end_valid       (job_end_valid),
      .job_end             (job_end),
      .job_end_ready       (job_end_ready),
      .job_end_room        (job_end_room),
      .aux_req_valid       (aux_req_valid),
      .aux_req             (aux_req),
      .aux_req_ready       (aux_req_ready),
      .aux_beat_valid      (aux_beat_valid),
      .aux_beat            (aux_beat),
      .issue_valid         (issue_valid),
      .issue               (issue),
      .issue_ready         (issue_ready),
      .retire_valid        (retire_valid),
      .retire              (retire),
      .retire_ready        (retire_ready),
      .park_valid          (park_valid),
      .park_slot           (park_slot),
      .unpark_valid        (unpark_valid),
      .unpark_slot         (unpark_slot),
      .head_valid          (head_valid),
      .head                (head),
      .window_release_valid(window_release_valid),
      .window_release_beats(window_release_beats)
  );

  // testbench state
  int unsigned seed;
  longint cycle;
  longint last_progress;
  logic [511:0] memory[logic [41:0]];
  bit error_beat[logic [41:0]];
  logic [47:0] heap;
  tbl_desc_t tables[TbCfg.num_tables];
  logic [31:0] versions[TbCfg.num_tables];
  int producer[MaxQueues];
  int consumer[MaxQueues];
  job_c to_post[MaxQueues][$];
  job_c posted[MaxQueues][$];
  job_c active[MaxQueues];
  job_c taken[MaxQueues][$];
  bag_c slots[NumPorts][Slots];
  bit slot_busy[NumPorts][Slots];
  int granted[NumPorts][Slots];
  longint slot_free_at[NumPorts][Slots];
  aux_pending_t aux_pending[NumPorts][$];
  bit parked[NumPorts][Slots];
  int park_budget[NumPorts][Slots];
  int parked_issues;
  int queue_ends[MaxQueues];
  // mrb_out holds each taken job end for a while and withholds room meanwhile
  int end_hold[MaxQueues];
  bit end_withheld[MaxQueues];
  int grant_pipe;
  bit issue_stall[NumPorts];
  int held_park[NumPorts];
  longint unpark_at[NumPorts][Slots];
  longint arrive_at[NumPorts][Slots][$];
  int arrive_seq[NumPorts][Slots][$];
  beat_count_t release_queue[NumPorts][$];
  int window_rows_used[NumPorts];
  int window_beats_used[NumPorts];
  int jobs_posted;
  int jobs_ended;
  int rows_issued;
  int rows_retired;
  int errors_seen[int];
  int backpressure;
  bit shape_commit;
  bit shape_fmt;
  bit shape_invalid;
  bit shape_restore;
  int grad_bags;
  int skipped_segments;
  bit steady;
  longint first_end;
  longint last_end;
  int stream_latency;
  int last_granted;
  bit lookup_due;
  dispatch_grant_t lookup_grant;
  int bags_counted;
  longint first_bag_at;
  longint last_bag_at;

  function automatic void fail(string reason);
    $display("FAIL tb_mrb_fetch: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endfunction

  // memory model
  function automatic void write_bytes(logic [47:0] addr, longint value, int size);
    for (int i = 0; i < size; i++) begin
      logic [ 47:0] byte_addr = addr + 48'(i);
      logic [511:0] line = memory.exists(byte_addr[47:6]) ? memory[byte_addr[47:6]] : '0;
      line[byte_addr[5:0]*8+:8] = 8'(value >> (8 * i));
      memory[byte_addr[47:6]]   = line;
    end
  endfunction

  function automatic logic [47:0] alloc(int bytes, int align);
    logic [47:0] addr;
    addr = heap + 48'(($urandom % (64 / align)) * align);
    heap = ((addr + 48'(bytes) + 48'd63) & ~48'd63) + 48'd64;
    return addr;
  endfunction

  function automatic int data_bytes(tbl_desc_t desc);
    case (desc.fmt)
      FmtFp32: return int'(desc.dim) * 4;
      FmtBf16, FmtFp16: return int'(desc.dim) * 2;
      FmtInt8: return int'(desc.dim);
      default: return int'(desc.dim) / 2;
    endcase
  endfunction

  function automatic bit desc_ok(tbl_desc_t desc);
    int bytes = data_bytes(desc) + ((desc.fmt == FmtInt8 || desc.fmt == FmtInt4) ? 4 : 0);
    return desc.dim >= 8 && desc.dim <= 512 && desc.dim % 8 == 0 && desc.fmt <= FmtInt4 &&
        desc.stride % 64 == 0 && int'(desc.stride) >= bytes;
  endfunction

  function automatic bit index_bad(job_c job, longint index);
    if (job.grad) return 0;
    return index < 0 || index >= longint'(tables[job.table_id].rows);
  endfunction

  function automatic bit row_bad(job_c job, tbl_desc_t desc, longint row);
    return row < 0 || row >= longint'(desc.rows);
  endfunction

  // vector sizes of the specification, in bytes
  function automatic logic [47:0] output_size(logic [1:0] out_fmt, int dim);
    return 48'(((dim * (out_fmt == 2'(OutFp32) ? 4 : 2)) + 63) / 64 * 64);
  endfunction

  function automatic logic [47:0] grad_size(int dim);
    return 48'((dim * 4 + 63) / 64 * 64);
  endfunction

  // expected outcome, bag by bag in dispatch order
  function automatic void expect_outcome(job_c job);
    int w = job.off64 ? 8 : 4;
    job.exp_error = ErrNone;
    job.exp_first_bad = NoBadBag;
    job.exp_bags_min = 0;
    job.exp_bags_max = 0;
    if (job.fault == FaultDescRead) begin
      job.exp_error = ErrDescRead;
      return;
    end
    if (!(job.op inside {4'(OpLookup), 4'(OpGrad)}) || job.table_id >= TbCfg.num_tables ||
        job.num_bags > MaxBags || job.oor == 2'd3 ||
        (job.op == 4'(OpLookup) && job.out_fmt == 2'd3) ||
        (job.op == 4'(OpGrad) && job.pool == PoolMax)) begin
      job.exp_error = ErrBadDesc;
      return;
    end
    for (int b = 0; b < int'(job.num_bags); b++) begin
      longint rows = job.offsets[b+1] - job.offsets[b];
      bit hit = 0;
      if (job.fault == FaultOffsetRead) begin
        logic [47:0] end_word = job.offsets_addr + 48'((b + 1) * w);
        logic [47:0] start_word = job.offsets_addr + 48'(b * w);
        if ((b == 0 && start_word[47:6] == job.fault_beat[47:6]) ||
            end_word[47:6] == job.fault_beat[47:6]) begin
          job.exp_error = ErrOffsetRead;
          job.exp_first_bad = b;
          job.exp_bags_min = b;
          job.exp_bags_max = b;
          return;
        end
      end
      if (job.fault == FaultRowsRead && job.grad) begin
        logic [47:0] row_word = job.rows_addr + 48'(b * (job.idx64 ? 8 : 4));
        if (row_word[47:6] == job.fault_beat[47:6]) begin
          job.exp_error = ErrOffsetRead;
          job.exp_first_bad = b;
          job.exp_bags_min = b;
          job.exp_bags_max = b;
          return;
        end
      end
      if (rows < 0 || rows > (job.grad ? MaxSegmentRows : longint'(MaxBagRows))) begin
        job.exp_error = ErrBadOffsets;
        job.exp_first_bad = b;
        job.exp_bags_min = b;
        job.exp_bags_max = b;
        return;
      end
      if (b == 0 && (!desc_ok(tables[job.table_id]) ||
                     (job.grad && tables[job.table_id].fmt inside {FmtInt8, FmtInt4}))) begin
        job.exp_error = ErrBadDesc;
        job.exp_first_bad = 0;
        job.exp_bags_min = 1;
        job.exp_bags_max = 1;
        return;
      end
      if (job.fault == FaultShape && b == job.shape_bag) begin
        job.exp_error = job.shape_invalid ? ErrBadDesc : ErrShapeChange;
        job.exp_first_bad = b;
        job.exp_bags_min = b + 1;
        job.exp_bags_max = b + 1;
        return;
      end
      if (job.grad && row_bad(job, tables[job.table_id], job.seg_rows[b])) begin
        if (job.oor == 2'(OorAbort)) begin
          job.exp_error = ErrIndexRange;
          job.exp_first_bad = b;
          job.exp_bags_min = b + 1;
          job.exp_bags_max = int'(job.num_bags);
          return;
        end
        // a skipped segment reads no entry
        continue;
      end
      for (longint p = job.offsets[b]; p < job.offsets[b+1]; p++) begin
        logic [47:0] index_addr = job.indices_addr + 48'(p * (job.idx64 ? 8 : 4));
        logic [47:0] weight_addr = job.weights_addr + 48'(p * 4);
        if (job.fault == FaultIndexRead && index_addr[47:6] == job.fault_beat[47:6]) begin
          job.exp_error = ErrIndexRead;
          hit = 1;
        end else if (job.fault == FaultWeightRead && weight_addr[47:6] == job.fault_beat[47:6]) begin
          job.exp_error = ErrWeightRead;
          hit = 1;
        end else if (job.oor == 2'(OorAbort) && index_bad(job, job.indices[p])) begin
          job.exp_error = ErrIndexRange;
          hit = 1;
        end
        if (hit) break;
      end
      if (hit) begin
        job.exp_first_bad = b;
        job.exp_bags_min  = b + 1;
        job.exp_bags_max  = int'(job.num_bags);
        return;
      end
    end
    job.exp_bags_min = int'(job.num_bags);
    job.exp_bags_max = int'(job.num_bags);
  endfunction

  // job construction
  function automatic job_c make_job(int queue_id, fault_e fault, int max_bags, int max_rows,
                                    bit grad = 0, bit exact = 0, int long_rows = 0,
                                    bit empty_stop = 0);
    job_c job = new();
    int w;
    int total;
    int huge_bag = -1;
    int long_bag = -1;
    logic [47:0] word_addr;
    job.queue_id = queue_id;
    job.fault = fault;
    job.grad = grad;
    job.op = grad ? 4'(OpGrad) : 4'(OpLookup);
    job.table_id = $urandom % 6;
    if (grad) begin
      int usable[$] = '{0, 1, 4, 5};
      job.table_id = usable[$urandom%usable.size()];
    end
    job.pool = pool_mode_e'($urandom % 4);
    if (grad && job.pool == PoolMax) job.pool = PoolWsum;
    job.output_addr = 48'h5550_0000_0000 + 48'($urandom % 4096);
    job.grads_addr = 48'h6660_0000_0000 + 48'($urandom % 64 * 64);
    job.state_addr = 48'h7770_0000_0000 + 48'($urandom % 1024 * 4);
    job.learning_rate = $urandom;
    job.epsilon = $urandom;
    job.seed = $urandom;
    job.optimizer = 1'($urandom % 2);
    job.shape_fmt = grad && $urandom % 2 == 0;
    job.order = order_e'($urandom % 2);
    job.oor = 2'($urandom % 3);
    job.idx64 = 1'($urandom % 2);
    job.off64 = 1'($urandom % 2);
    job.out_fmt = 2'($urandom % 3);
    job.num_bags = $urandom % (max_bags + 1);
    if (exact) begin
      job.num_bags = max_bags;
      job.table_id = 0;
      job.order = OrderArrival;
      job.oor = 2'(OorZero);
    end
    // a long segment needs a table that gradient jobs can update
    if (long_rows > 0) job.table_id = 0;
    job.tag = $urandom;
    job.shape_bag = -1;
    if (fault == FaultAbort) job.oor = 2'(OorAbort);
    if (fault == FaultWeightRead) job.pool = PoolWsum;
    if (fault == FaultBadTable) job.table_id = 6;
    if (fault == FaultShape) begin
      job.table_id  = 7;
      job.shape_bag = 1 + $urandom % 2;
      if (job.num_bags < 4) job.num_bags = 4;
    end
    if (fault inside {FaultAbort, FaultIndexRead, FaultWeightRead, FaultOffsetRead,
                      FaultBadOffsets, FaultBadTable, FaultHuge, FaultRowsRead, FaultQuant} &&
        job.num_bags == 0) begin
      job.num_bags = 1;
    end
    if (fault == FaultQuant) job.table_id = 2 + $urandom % 2;
    if (long_rows > 0 && job.num_bags < 3) job.num_bags = 3;
    // a gradient segment only goes past its limit with 64-bit offsets
    if (fault == FaultHuge && grad) job.off64 = 1'b1;
    if (fault == FaultBadFields) begin
      case ($urandom % 5)
        0:
        if (grad) job.pool = PoolMax;
        else job.op = 4'($urandom % 2 == 0 ? 0 : 3 + $urandom % 13);
        1: job.table_id = 8 + $urandom % 4;
        2: job.num_bags = MaxBags + 1 + $urandom % 4;
        3: job.oor = 2'd3;
        default: job.out_fmt = 2'd3;
      endcase
    end

    // offsets
    job.offsets = new[job.num_bags > MaxBags ? 1 : job.num_bags + 1];
    job.offsets[0] = $urandom % 40;
    for (int b = 0; b < job.offsets.size() - 1; b++) begin
      int rows = ($urandom % 4 == 0) ? 0 : $urandom % (max_rows + 1);
      if ($urandom % 8 == 0) rows = $urandom % 3;
      if (exact) rows = max_rows;
      if (empty_stop && b == (fault == FaultShape ? job.shape_bag : 0)) rows = 0;
      job.offsets[b+1] = job.offsets[b] + rows;
    end
    if (long_rows > 0) begin
      long_bag = 1;
      for (int i = long_bag + 1; i < job.offsets.size(); i++)
      job.offsets[i] += long_rows - (job.offsets[long_bag+1] - job.offsets[long_bag]);
    end
    if (fault == FaultHuge) begin
      longint limit = grad ? MaxSegmentRows : longint'(MaxBagRows);
      huge_bag = $urandom % (job.offsets.size() - 1);
      for (int i = huge_bag + 1; i < job.offsets.size(); i++)
      job.offsets[i] += limit + 1 - (job.offsets[huge_bag+1] - job.offsets[huge_bag]);
    end
    if (fault == FaultBadOffsets) begin
      int b = $urandom % (job.offsets.size() - 1);
      job.offsets[b+1] = job.offsets[b] - 1 - $urandom % 3;
      for (int i = b + 2; i < job.offsets.size(); i++)
      job.offsets[i] = job.offsets[i-1] + $urandom % 5;
      // The entries are unsigned, so an end below zero would wrap to a large end above the
      // start, which is a legal gradient segment. Shift the array up instead.
      if (job.offsets[b+1] < 0) begin
        longint shift = -job.offsets[b+1];
        foreach (job.offsets[i]) job.offsets[i] += shift;
      end
    end
    w = job.off64 ? 8 : 4;
    job.offsets_addr = alloc(job.offsets.size() * w, w);
    for (int k = 0; k < job.offsets.size(); k++) begin
      write_bytes(job.offsets_addr + 48'(k * w), job.offsets[k], w);
    end

    // indices and weights
    total = 0;
    for (int k = 0; k < job.offsets.size(); k++) begin
      if (huge_bag >= 0 && k > huge_bag) break;
      if (job.offsets[k] + 1 > total) total = int'(job.offsets[k]) + 1;
    end
    job.indices = new[total];
    job.weights = new[total];
    w = job.idx64 ? 8 : 4;
    job.indices_addr = alloc(total * w, w);
    job.weights_addr = alloc(total * 4, 4);
    for (int p = 0; p < total; p++) begin
      longint rows = longint'(tables[job.table_id<8?job.table_id : 0].rows);
      job.indices[p] = longint'($urandom) % rows;
      if (grad) begin
        // entries name forward bags, so any nonnegative value is an address
        job.indices[p] = longint'($urandom % (1 << 20));
      end else if (job.oor != 2'(OorAbort) || fault == FaultAbort) begin
        case ($urandom % 24)
          0: job.indices[p] = -1 - longint'($urandom % 100);
          1: job.indices[p] = rows + longint'($urandom % 3);
          2: if (job.idx64) job.indices[p] = (longint'(1) << 32) + longint'($urandom % 10);
          default: ;
        endcase
      end
      if (!job.idx64 && (job.indices[p] > 32'sh7fff_ffff)) job.indices[p] = -5;
      job.weights[p] = $urandom;
      write_bytes(job.indices_addr + 48'(p * w), job.indices[p], w);
      write_bytes(job.weights_addr + 48'(p * 4), longint'(job.weights[p]), 4);
    end
    if (fault == FaultAbort && total > int'(job.offsets[0]) && !grad) begin
      int p = int'(job.offsets[0]) + $urandom % (total - int'(job.offsets[0]));
      begin
        job.indices[p] = -7;
        write_bytes(job.indices_addr + 48'(p * w), job.indices[p], w);
      end
    end

    // segment rows
    job.seg_rows = new[job.offsets.size() > 1 ? job.offsets.size() - 1 : 0];
    job.rows_addr = alloc((job.seg_rows.size() + 1) * w, w);
    foreach (job.seg_rows[b]) begin
      longint rows = longint'(tables[job.table_id<8?job.table_id : 0].rows);
      job.seg_rows[b] = longint'($urandom) % rows;
      if (job.oor != 2'(OorAbort)) begin
        case ($urandom % 10)
          0: job.seg_rows[b] = -1 - longint'($urandom % 100);
          1: job.seg_rows[b] = rows + longint'($urandom % 3);
          2: if (job.idx64) job.seg_rows[b] = (longint'(1) << 32) + longint'($urandom % 10);
          default: ;
        endcase
      end
    end
    if (long_bag >= 0) begin
      job.seg_rows[long_bag] = longint'($urandom) % longint'(tables[job.table_id].rows);
    end
    if (grad && fault == FaultAbort && job.seg_rows.size() != 0) begin
      job.seg_rows[$urandom%job.seg_rows.size()] = -3;
    end
    foreach (job.seg_rows[b]) begin
      if (!job.idx64 && job.seg_rows[b] > 32'sh7fff_ffff) job.seg_rows[b] = -9;
      write_bytes(job.rows_addr + 48'(b * w), job.seg_rows[b], w);
    end

    // read faults
    job.fault_beat = '1;
    if (fault == FaultRowsRead && job.seg_rows.size() != 0) begin
      job.fault_beat = job.rows_addr + 48'(($urandom % job.seg_rows.size()) * w);
    end
    if (fault == FaultOffsetRead) begin
      int k = $urandom % job.offsets.size();
      job.fault_beat = job.offsets_addr + 48'(k * (job.off64 ? 8 : 4));
    end
    if ((fault == FaultIndexRead || fault == FaultWeightRead) && total > int'(job.offsets[0])) begin
      int p = int'(job.offsets[0]) + $urandom % (total - int'(job.offsets[0]));
      job.fault_beat = (fault == FaultIndexRead) ? job.indices_addr + 48'(p * w) :
          job.weights_addr + 48'(p * 4);
    end
    if (job.fault_beat != '1) error_beat[job.fault_beat[47:6]] = 1;
    return job;
  endfunction

  function automatic void post_job(job_c job);
    logic [1023:0] raw;
    logic [47:0] slot_addr;
    int q = job.queue_id;
    raw = '0;
    raw[JobCtrlOpLsb+:4] = job.op;
    raw[JobCtrlPoolLsb+:2] = job.pool;
    raw[JobCtrlOrderBit] = job.order;
    raw[JobCtrlOorLsb+:2] = job.oor;
    raw[JobCtrlIdx64Bit] = job.idx64;
    raw[JobCtrlOff64Bit] = job.off64;
    raw[JobCtrlOutFmtLsb+:2] = job.out_fmt;
    raw[JobCtrlTableLsb+:6] = 6'(job.table_id);
    raw[63:32] = job.num_bags;
    raw[95:64] = job.tag;
    raw[128+:48] = job.offsets_addr;
    raw[192+:48] = job.indices_addr;
    raw[256+:48] = job.weights_addr;
    raw[JobCtrlOptBit] = job.optimizer;
    raw[320+:48] = job.output_addr;
    raw[384+:32] = job.learning_rate;
    raw[416+:32] = job.epsilon;
    raw[448+:32] = job.seed;
    raw[512+:48] = job.grads_addr;
    raw[576+:48] = job.rows_addr;
    raw[640+:48] = job.state_addr;
    slot_addr = queue_cfg[q].ring_base + 48'((producer[q] % (1 << RingLog2)) * 128);
    memory[slot_addr[47:6]] = raw[511:0];
    memory[slot_addr[47:6]+1] = raw[1023:512];
    if (job.fault == FaultDescRead) error_beat[slot_addr[47:6]+42'($urandom%2)] = 1;
    job.ring_index = producer[q] & 16'hffff;
    producer[q]++;
    posted[q].push_back(job);
    jobs_posted++;
  endfunction

  // gradient bags always sum in entry order
  function automatic bit ordered(bag_c b);
    return b.job.order == OrderDeterministic || b.job.grad;
  endfunction

  // a sequence number names the entry at or above the lowest open one with the same low bits
  function automatic int entry_of(bag_c b, seq_t seq);
    return b.low + int'(seq_t'(seq - seq_t'(b.low)));
  endfunction

  function automatic void close_entry(bag_c b, int entry);
    b.done[entry] = 1;
    while (b.low < b.rows && b.done[b.low]) b.low++;
  endfunction

  // request-side checks
  function automatic void check_issue(int p, row_req_t req);
    bag_c b = slots[p][req.slot];
    int entry;
    longint pos;
    longint index;
    logic [47:0] addr;
    if (!slot_busy[p][req.slot] || b == null)
      fail($sformatf("issue on idle slot %0d or before its bag", req.slot));
    entry = entry_of(b, req.seq);
    if (entry >= b.rows || b.done[entry])
      fail($sformatf("issue seq %0d bag %0d twice or past end", req.seq, b.bag));
    if (parked[p][req.slot]) begin
      if (park_budget[p][req.slot] == 0)
        fail($sformatf("more than %0d rows of parked slot %0d issued", ParkedIssueLimit, req.slot));
      park_budget[p][req.slot]--;
      parked_issues++;
    end
    pos = b.job.offsets[b.bag] + entry;
    index = b.job.indices[pos];
    if (index_bad(b.job, index)) fail($sformatf("out of range index %0d issued", index));
    if (b.skip_all) fail("entry of a skipped segment issued");
    if (b.job.grad) begin
      addr = b.job.grads_addr + 48'(32'(index)) * grad_size(int'(b.desc.dim));
      if (req.weight != b.job.weights[pos]) fail("entry weight");
      if (req.fmt != FmtFp32 || req.dim != b.desc.dim || !req.direct) fail("entry format");
      if (48'(req.beats) * 64 != grad_size(int'(b.desc.dim))) fail("entry beats");
    end else begin
      addr = b.desc.base + 48'(index) * 48'(b.desc.stride);
      if (req.weight != (b.job.pool == PoolWsum ? b.job.weights[pos] : 32'h3f80_0000))
        fail("weight");
      if (req.fmt != b.desc.fmt || req.dim != b.desc.dim || req.direct) fail("format");
      if (int'(req.beats) != (data_bytes(b.desc) + 63) / 64) fail("beats");
    end
    if (req.row != 32'(index)) fail($sformatf("row %0h expected %0h", req.row, index));
    if (req.addr != addr) fail($sformatf("addr %0h expected %0h", req.addr, addr));
    if (req.table_id != 6'(b.job.table_id) || req.version != b.version) fail("table or version");
    if (req.epoch != 1'b0) fail("epoch");
    if (!ordered(b) && req.reserved) fail("reserved in arrival order");
    if (ordered(b)) begin
      if (!req.reserved && entry != b.sent_head)
        fail($sformatf("unreserved row %0d is not the head %0d", req.seq, b.sent_head));
      if (req.reserved) begin
        window_rows_used[p]++;
        window_beats_used[p] += int'(req.beats);
        if (window_rows_used[p] > TbCfg.window_rows || window_beats_used[p] > TbCfg.window_beats)
          fail($sformatf(
               "window credit overrun pipe %0d rows %0d beats %0d dut %0d %0d",
               p,
               window_rows_used[p],
               window_beats_used[p],
               p == 0 ? u_dut.g_pipe[0].u_slots.row_credit_q : u_dut.g_pipe[1].u_slots.row_credit_q,
               p == 0 ? u_dut.g_pipe[0].u_slots.beat_credit_q : u_dut.g_pipe[1].u_slots.beat_credit_q
               ));
      end
    end
    close_entry(b, entry);
    b.reserved[entry] = req.reserved;
    b.accounted++;
    arrive_at[p][req.slot].push_back(cycle + 2 + (steady ? 0 : $urandom % 40));
    arrive_seq[p][req.slot].push_back(entry);
    rows_issued++;
  endfunction

  function automatic void check_retire(int p, row_retire_t run);
    bag_c b = slots[p][run.slot];
    int first;
    if (!slot_busy[p][run.slot] || b == null) fail("retire on idle slot or before its bag");
    first = entry_of(b, run.seq);
    if (run.count == 0 || longint'(first) + longint'(run.count) > longint'(b.rows))
      fail("retire run past end");
    if (run.count > 1 && run.kind != RetirePoison && !b.skip_all) fail("merged zero or skip run");
    for (int s = first; s < first + int'(run.count); s++) begin
      longint index = b.job.indices[b.job.offsets[b.bag]+s];
      if (b.done[s]) fail($sformatf("row %0d of bag %0d retired twice", s, b.bag));
      case (run.kind)
        RetireZero:
        if (!index_bad(b.job, index) || b.job.oor != 2'(OorZero)) fail("bad zero retire");
        RetireSkip:
        if (!b.skip_all && (!index_bad(b.job, index) || b.job.oor != 2'(OorSkip)))
          fail("bad skip retire");
        RetirePoison:
        if (!b.poisoned_ok)
          fail($sformatf("poison in clean bag %0d job err %0d", b.bag, b.job.exp_error));
        default: fail("retire kind");
      endcase
      close_entry(b, s);
      b.arrived[s] = 1;
      b.accounted++;
    end
    rows_retired += int'(run.count);
  endfunction

  function automatic void check_bag(bag_ctx_t ctx);
    job_c job = active[ctx.queue_id];
    bag_c b = new();
    int   index = int'(ctx.bag);
    tbl_desc_t desc;
    bit bad_desc;
    bit poison;
    int dim;
    if (job == null) fail("bag without a job");
    if (slots[ctx.pipe][ctx.slot] != null) fail("bag on a busy slot");
    if (int'(ctx.bag) != job.bags_seen)
      fail($sformatf("bag %0d expected %0d", ctx.bag, job.bags_seen));
    if (job.bags_seen >= job.exp_bags_max)
      fail($sformatf(
           "queue %0d bag %0d dispatched after a stop (max %0d, fault %s)",
           ctx.queue_id,
           ctx.bag,
           job.exp_bags_max,
           job.fault.name()
           ));
    if (longint'(ctx.rows) != job.offsets[index+1] - job.offsets[index])
      fail($sformatf(
           "queue %0d bag %0d rows %0d expected %0d",
           ctx.queue_id,
           ctx.bag,
           ctx.rows,
           job.offsets[index+1] - job.offsets[index]
           ));
    if (ctx.job != job.job_id) fail("job id");
    desc = tables[job.table_id];
    bad_desc = !desc_ok(desc) || (job.grad && index == 0 && desc.fmt inside {FmtInt8, FmtInt4});
    dim = bad_desc ? 8 : int'(desc.dim);
    poison = bad_desc || (job.fault == FaultShape && index == job.shape_bag) ||
        (job.grad && job.oor == 2'(OorAbort) && row_bad(job, desc, job.seg_rows[index]));
    if (ctx.poisoned != poison)
      fail($sformatf("queue %0d bag %0d poisoned %0d expected %0d", ctx.queue_id, ctx.bag,
                     ctx.poisoned, poison));
    if (int'(ctx.dim) != dim || ctx.version != versions[job.table_id] ||
        ctx.count_idx != count_idx_t'(job.table_id * 3) || ctx.table_id != 6'(job.table_id))
      fail("bag snapshot");
    if (job.grad) begin
      longint row = job.seg_rows[index];
      bit skip = row_bad(job, desc, row);
      if (ctx.pool != PoolWsum || ctx.order != OrderDeterministic || ctx.fmt != FmtFp32 ||
          ctx.grad != 1'b1)
        fail("gradient bag mode");
      if (ctx.grad_row != 32'(row) || ctx.grad_skip != skip)
        fail($sformatf("segment row %0h skip %0d expected %0h %0d", ctx.grad_row, ctx.grad_skip,
                       row, skip));
      if (!skip && ctx.target_addr != desc.base + 48'(row) * 48'(desc.stride))
        fail($sformatf("segment row address %0h", ctx.target_addr));
      if (!skip && ctx.state_addr != job.state_addr + 48'(row) * 4) fail("state address");
      if (ctx.optimizer != optimizer_e'(job.optimizer) || ctx.learning_rate != job.learning_rate ||
          ctx.epsilon != job.epsilon || ctx.seed != job.seed)
        fail("optimizer fields");
      b.skip_all = skip;
    end else begin
      logic [47:0] target;
      if (job.bags_seen == 0) job.job_dim = dim;
      target = {job.output_addr[47:6], 6'h00} + 48'(index) * output_size(job.out_fmt, job.job_dim);
      if (ctx.pool != job.pool || ctx.order != job.order ||
          ctx.out_fmt != out_fmt_e'(job.out_fmt) || ctx.grad != 1'b0 ||
          ctx.fmt != (bad_desc ? FmtFp32 : desc.fmt))
        fail("bag mode");
      if (ctx.target_addr != target)
        fail($sformatf("vector address %0h expected %0h", ctx.target_addr, target));
      if (ctx.grad_row != '0 || ctx.grad_skip || ctx.state_addr != '0 || ctx.optimizer != OptSgd ||
          ctx.learning_rate != '0 || ctx.epsilon != '0 || ctx.seed != '0)
        fail("gradient fields in a lookup bag");
    end
    if (job.bags_seen == 0) job.first_version = ctx.version;
    job.bags_seen++;
    b.job = job;
    b.bag = int'(ctx.bag);
    b.rows = int'(ctx.rows);
    b.done = new[b.rows];
    b.arrived = new[b.rows];
    b.reserved = new[b.rows];
    b.version = ctx.version;
    b.desc = tables[job.table_id];
    b.poisoned_ok = job.exp_error inside {ErrIndexRead, ErrWeightRead, ErrIndexRange,
                                          ErrBadDesc, ErrShapeChange} &&
        int'(ctx.bag) >= int'(job.exp_first_bad);
    slots[ctx.pipe][ctx.slot] = b;
    slot_busy[ctx.pipe][ctx.slot] = 1;
    slot_free_at[ctx.pipe][ctx.slot] = -1;
    arrive_at[ctx.pipe][ctx.slot].delete();
    arrive_seq[ctx.pipe][ctx.slot].delete();
    if (job.fault == FaultShape && int'(ctx.bag) == job.shape_bag - 1) begin
      shape_commit = 1;
      shape_fmt = job.shape_fmt;
      shape_invalid = job.shape_invalid;
    end
  endfunction

  function automatic void check_end(job_end_t record);
    job_c job = active[record.queue_id];
    if (job == null) fail("job end without a job");
    if (record.error != job.exp_error)
      fail($sformatf(
           "queue %0d job error %0h expected %0h (fault %s)",
           record.queue_id,
           record.error,
           job.exp_error,
           job.fault.name()
           ));
    if (record.first_bad_bag != job.exp_first_bad)
      fail($sformatf("first bad bag %0d expected %0d", record.first_bad_bag, job.exp_first_bad));
    if (int'(record.bags) != job.bags_seen || job.bags_seen < job.exp_bags_min || job.bags_seen > job.exp_bags_max)
      fail($sformatf(
           "bags %0d seen %0d expected %0d..%0d",
           record.bags,
           job.bags_seen,
           job.exp_bags_min,
           job.exp_bags_max
           ));
    if (int'(record.ring_index) != job.ring_index) fail("job end ring index");
    if (job.fault != FaultDescRead && (record.tag != job.tag || record.op != job_op_e'(job.op)))
      fail("job end fields");
    if (record.job != job.job_id) fail("job end id");
    if (record.version != (job.bags_seen == 0 ? 32'd0 : job.first_version)) fail("job end version");
    if (job.shape_bag >= 0) shape_restore = 1;
    errors_seen[int'(record.error)]++;
    active[record.queue_id] = taken[record.queue_id].size() != 0 ?
        taken[record.queue_id].pop_front() : null;
    jobs_ended++;
    queue_ends[record.queue_id]++;
    if (first_end < 0) first_end = cycle;
    last_end = cycle;
  endfunction

  // everything the testbench drives, decided on the falling edge
  task automatic drive();
    int candidates[$];

    grant_valid = 0;
    grant = '0;
    for (int p = 0; p < NumPorts; p++) begin
      aux_req_ready[p] = ($urandom % 100) >= backpressure;
      issue_ready[p] = ($urandom % 100) >= backpressure && !issue_stall[p];
      retire_ready[p] = ($urandom % 100) >= backpressure;
      park_valid[p] = 0;
      unpark_valid[p] = 0;
      head_valid[p] = 0;
      window_release_valid[p] = 0;
      aux_beat_valid[p] = 0;
      aux_beat[p] = '0;
    end
    for (int q = 0; q < MaxQueues; q++) job_end_room[q] = end_hold[q] == 0 && !end_withheld[q];
    job_end_ready = job_end_room[job_end.queue_id];

    for (int q = 0; q < MaxQueues; q++) begin
      while (to_post[q].size() != 0 && producer[q] - consumer[q] < (1 << RingLog2)) begin
        post_job(to_post[q].pop_front());
      end
      job_pending[q] = producer[q] != consumer[q];
      queue_consumer[q] = ring_idx_t'(consumer[q]);
    end

    // memory answers, any order across reads
    for (int p = 0; p < NumPorts; p++) begin
      int ready_list[$];
      foreach (aux_pending[p][i]) if (aux_pending[p][i].ready_at <= cycle) ready_list.push_back(i);
      if (ready_list.size() != 0 && (steady || $urandom % 4 != 0)) begin
        int i = steady ? ready_list[0] : ready_list[$urandom%ready_list.size()];
        logic [41:0] line = aux_pending[p][i].addr[47:6] + 42'(aux_pending[p][i].next);
        aux_beat_valid[p] = 1;
        aux_beat[p].tag = aux_pending[p][i].tag;
        aux_beat[p].beat = 2'(aux_pending[p][i].next);
        aux_beat[p].last = aux_pending[p][i].next == aux_pending[p][i].beats - 1;
        aux_beat[p].error = error_beat.exists(line);
        aux_beat[p].data = error_beat.exists(line) ?
            {16{$urandom}} : (memory.exists(line) ? memory[line] : '0);
      end
    end

    // qsched: one grant at most, to an offering queue with a free slot
    if (steady || $urandom % 3 != 0) begin
      for (int q = 0; q < MaxQueues; q++) if (offer_valid[q] && q != last_granted) candidates.push_back(q);
      if (candidates.size() != 0) begin
        int q = candidates[$urandom%candidates.size()];
        int p = grant_pipe >= 0 ? grant_pipe : $urandom % NumPorts;
        int free_slots[$];
        for (int s = 0; s < Slots; s++) if (!slot_busy[p][s]) free_slots.push_back(s);
        if (free_slots.size() != 0) begin
          grant_valid = 1;
          grant.queue_id = queue_t'(q);
          grant.pipe = 1'(p);
          grant.slot = slot_t'(free_slots[$urandom%free_slots.size()]);
        end
      end
    end

    for (int p = 0; p < NumPorts; p++) begin
      // rowlock: park and unpark
      for (int s = 0; s < Slots; s++) begin
        if (parked[p][s] && unpark_at[p][s] <= cycle && !unpark_valid[p] && held_park[p] != s) begin
          unpark_valid[p] = 1;
          unpark_slot[p]  = slot_t'(s);
        end
      end
      if (held_park[p] >= 0 && !parked[p][held_park[p]] && !unpark_valid[p]) begin
        park_valid[p] = 1;
        park_slot[p]  = slot_t'(held_park[p]);
      end else if (!steady && $urandom % 64 == 0) begin
        int s = $urandom % Slots;
        if (!parked[p][s] && !(unpark_valid[p] && int'(unpark_slot[p]) == s)) begin
          park_valid[p] = 1;
          park_slot[p]  = slot_t'(s);
        end
      end

      // pool: heads and window releases
      for (int s = 0; s < Slots; s++) begin
        bag_c b = slots[p][s];
        if (slot_busy[p][s] && b != null && ordered(b) && b.head != b.sent_head &&
            !head_valid[p]) begin
          head_valid[p] = 1;
          head[p].slot  = slot_t'(s);
          head[p].seq   = seq_t'(b.head);
        end
      end
      if (release_queue[p].size() != 0 && $urandom % 2 == 0) begin
        window_release_valid[p] = 1;
        window_release_beats[p] = release_queue[p][0];
      end
    end
  endtask

  // transfers that happen on the coming rising edge
  task automatic sample ();
    for (int p = 0; p < NumPorts; p++) begin
      if (park_valid[p]) begin
        parked[p][park_slot[p]] = 1;
        park_budget[p][park_slot[p]] = ParkedIssueLimit;
        unpark_at[p][park_slot[p]] = cycle + 1 + $urandom % 60;
      end
      if (unpark_valid[p]) parked[p][unpark_slot[p]] = 0;
      // the head was driven from this bag's own count, which has not moved since
      if (head_valid[p]) slots[p][head[p].slot].sent_head = slots[p][head[p].slot].head;
      if (window_release_valid[p]) begin
        window_rows_used[p]--;
        window_beats_used[p] -= int'(window_release_beats[p]);
        void'(release_queue[p].pop_front());
      end
      if (aux_req_valid[p] && aux_req_ready[p]) begin
        aux_pending_t entry;
        logic [1:0] kind = aux_req[p].tag[9:8];
        entry.addr = aux_req[p].addr;
        entry.beats = int'(aux_req[p].beats);
        entry.tag = aux_req[p].tag;
        entry.next = 0;
        entry.ready_at = steady ? cycle + stream_latency :
            cycle + 3 + (($urandom % 8 == 0) ? $urandom % 300 : $urandom % 30);
        if (aux_req[p].addr[5:0] != 0) fail("unaligned aux read");
        if (kind <= 2'd1 && 32'(aux_req[p].tag[0]) != p) fail("job read on the wrong port");
        aux_pending[p].push_back(entry);
        last_progress = cycle;
      end
      if (aux_beat_valid[p]) begin
        foreach (aux_pending[p][i]) begin
          if (aux_pending[p][i].tag == aux_beat[p].tag && aux_pending[p][i].ready_at <= cycle &&
              2'(aux_pending[p][i].next) == aux_beat[p].beat) begin
            aux_pending[p][i].next++;
            if (aux_pending[p][i].next == aux_pending[p][i].beats) aux_pending[p].delete(i);
            break;
          end
        end
      end
      if (issue_valid[p] && issue_ready[p]) begin
        check_issue(p, issue[p]);
        last_progress = cycle;
      end
      if (retire_valid[p] && retire_ready[p]) begin
        check_retire(p, retire[p]);
        last_progress = cycle;
      end
    end

    if (job_take_valid) begin
      int   q = int'(job_take_queue);
      job_c job;
      if (posted[q].size() == 0) fail("take with nothing posted");
      if (taken[q].size() != 0) fail("second descriptor taken ahead of the running job");
      job = posted[q].pop_front();
      if (active[q] == null) active[q] = job;
      else taken[q].push_back(job);
      consumer[q]++;
      last_progress = cycle;
      if (job.fault == FaultDescRead) begin
        logic [47:0] slot_addr = queue_cfg[q].ring_base + 48'((job.ring_index % (1 << RingLog2)) * 128);
        error_beat.delete(slot_addr[47:6]);
        error_beat.delete(slot_addr[47:6] + 1);
      end
    end
    // a gradient bag leaves after its segment row address is formed, a lookup bag in the cycle
    // after its grant
    if (lookup_due) begin
      if (!bag_valid || bag.grad || bag.queue_id != lookup_grant.queue_id ||
          bag.slot != lookup_grant.slot || bag.pipe != lookup_grant.pipe)
        fail("bag does not match grant");
    end else if (bag_valid && !bag.grad) begin
      fail("lookup bag without a grant");
    end
    lookup_due = 0;
    last_granted = grant_valid && grant_ready ? int'(grant.queue_id) : -1;
    if (grant_valid && grant_ready) begin
      job_c job = active[grant.queue_id];
      if (!snap_take) fail("grant without snapshot");
      if (job != null && job.grad) begin
        if (granted[grant.pipe][grant.slot] >= 0) fail("slot granted twice");
        granted[grant.pipe][grant.slot] = int'(grant.queue_id);
      end else begin
        lookup_due = 1;
        lookup_grant = grant;
      end

      // the slot leaves the free list at its grant, as in the scheduler
      slot_busy[grant.pipe][grant.slot] = 1;
      slot_free_at[grant.pipe][grant.slot] = -1;
    end
    if (bag_valid) begin
      if (bag.grad) begin
        if (granted[bag.pipe][bag.slot] != int'(bag.queue_id))
          fail($sformatf("gradient bag on pipe %0d slot %0d without its grant", bag.pipe,
                         bag.slot));
        granted[bag.pipe][bag.slot] = -1;
        grad_bags++;
      end
      if (active[bag.queue_id] != null && active[bag.queue_id].bags_seen == 0)
        active[bag.queue_id].job_id = bag.job;
      check_bag(bag);
      if (bag.grad_skip) skipped_segments++;
      if (first_bag_at < 0) first_bag_at = cycle;
      last_bag_at = cycle;
      bags_counted++;
      last_progress = cycle;
    end
    if (job_end_valid && !job_end_room[job_end.queue_id]) fail("job end of a queue without room");
    if (job_end_valid && job_end_ready) begin
      end_hold[job_end.queue_id] = backpressure == 0 ? 0 : 1 + $urandom % (4 * backpressure);
      if (active[job_end.queue_id] != null && active[job_end.queue_id].bags_seen == 0)
        active[job_end.queue_id].job_id = job_end.job;
      check_end(job_end);
      last_progress = cycle;
    end

    // Table commits land between cycles, never under a snapshot. They follow the bag checks,
    // because a bag shows the snapshot of the cycle before.
    if (shape_commit) begin
      if (shape_invalid) begin
        tables[7].dim = 10'd12;
      end else if (shape_fmt) begin
        tables[7].fmt = FmtBf16;
      end else begin
        tables[7].dim = tables[7].dim + 8;
        tables[7].stride = 16'd256;
      end
      versions[7]++;
      shape_commit = 0;
    end
    if (shape_restore) begin
      tables[7] = '{
          base: 48'h0000_7000_0000,
          rows: 32'd50,
          dim: 10'd16,
          fmt: FmtFp32,
          stride: 16'd64
      };
      versions[7]++;
      shape_restore = 0;
    end
  endtask

  // pool model: rows arrive, heads advance, slots free
  task automatic advance_models();
    for (int q = 0; q < MaxQueues; q++) if (end_hold[q] != 0) end_hold[q]--;
    for (int p = 0; p < NumPorts; p++) begin
      for (int s = 0; s < Slots; s++) begin
        bag_c b = slots[p][s];
        if (!slot_busy[p][s] || b == null) continue;
        for (int i = arrive_at[p][s].size() - 1; i >= 0; i--) begin
          if (arrive_at[p][s][i] <= cycle) begin
            b.arrived[arrive_seq[p][s][i]] = 1;
            arrive_at[p][s].delete(i);
            arrive_seq[p][s].delete(i);
          end
        end
        while (b.head < b.rows && b.arrived[b.head]) begin
          if (b.reserved[b.head])
            release_queue[p].push_back(beat_count_t'((data_bytes(b.desc) + 63) / 64));
          b.head++;
        end
        if (b.accounted == b.rows && b.head == b.rows) begin
          if (slot_free_at[p][s] < 0) slot_free_at[p][s] = cycle + 1 + (steady ? 0 : $urandom % 20);
          else if (slot_free_at[p][s] <= cycle &&
                   (!ordered(b) || b.sent_head == b.head)) begin
            slot_busy[p][s] = 0;
            slots[p][s] = null;
          end
        end
      end
    end
  endtask

  task automatic reset_models();
    lookup_due = 0;
    foreach (end_hold[q]) end_hold[q] = 0;
    aux_pending[0].delete();
    aux_pending[1].delete();
    for (int p = 0; p < NumPorts; p++) begin
      release_queue[p].delete();
      window_rows_used[p]  = 0;
      window_beats_used[p] = 0;
      for (int s = 0; s < Slots; s++) begin
        slot_busy[p][s] = 0;
        granted[p][s] = -1;
        slots[p][s] = null;
        parked[p][s] = 0;
        park_budget[p][s] = 0;
        arrive_at[p][s].delete();
        arrive_seq[p][s].delete();
      end
    end
    for (int q = 0; q < MaxQueues; q++) begin
      if (active[q] != null) jobs_ended++;
      active[q] = null;
      jobs_ended += taken[q].size();
      taken[q].delete();
      jobs_ended += posted[q].size() + to_post[q].size();
      jobs_posted += to_post[q].size();
      posted[q].delete();
      to_post[q].delete();
      consumer[q] = producer[q];
    end
    error_beat.delete();
  endtask

  task automatic run_until_idle(longint limit);
    longint start = cycle;
    while (jobs_ended != jobs_posted + 0 || pending_posts() != 0) begin
      @(negedge clk);
      drive();
      #1;
      sample ();
      advance_models();
      if (cycle - last_progress > Watchdog) fail("hang");
      if (cycle - start > limit) fail("phase did not finish");
    end
  endtask

  task automatic run_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      drive();
      #1;
      sample ();
      advance_models();
    end
  endtask

  function automatic int pending_posts();
    int total = 0;
    for (int q = 0; q < MaxQueues; q++) total += to_post[q].size();
    return total;
  endfunction

  function automatic void queue_job(job_c job);
    expect_outcome(job);
    to_post[job.queue_id].push_back(job);
  endfunction

  function automatic fault_e random_fault();
    int pick = $urandom % 100;
    if (pick < 60) return FaultNone;
    if (pick < 66) return FaultAbort;
    if (pick < 72) return FaultIndexRead;
    if (pick < 77) return FaultWeightRead;
    if (pick < 82) return FaultOffsetRead;
    if (pick < 86) return FaultBadOffsets;
    if (pick < 89) return FaultDescRead;
    if (pick < 92) return FaultBadFields;
    if (pick < 95) return FaultBadTable;
    if (pick < 97) return FaultRowsRead;
    if (pick < 98) return FaultQuant;
    return FaultNone;
  endfunction

  // one job on queue 0 at a fixed latency with no backpressure
  task automatic steady_run(job_c job, int latency);
    steady = 1;
    backpressure = 0;
    stream_latency = latency;
    queue_job(job);
    first_bag_at = -1;
    bags_counted = 0;
    run_until_idle(2000000);
    steady = 0;
    backpressure = 30;
    stream_latency = StreamLatency;
  endtask

  function automatic real bag_rate();
    return last_bag_at > first_bag_at ?
        real'(bags_counted - 1) / real'(last_bag_at - first_bag_at) : 0.0;
  endfunction

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    clk = 0;
    cycle = 0;
    last_progress = 0;
    heap = HeapArea;
    backpressure = 30;
    shape_commit = 0;
    shape_fmt = 0;
    shape_invalid = 0;
    shape_restore = 0;
    grad_bags = 0;
    skipped_segments = 0;
    steady = 0;
    stream_latency = StreamLatency;
    parked_issues = 0;
    foreach (queue_ends[q]) queue_ends[q] = 0;
    foreach (end_hold[q]) end_hold[q] = 0;
    foreach (end_withheld[q]) end_withheld[q] = 0;
    grant_pipe = -1;
    for (int p = 0; p < NumPorts; p++) begin
      issue_stall[p] = 0;
      held_park[p] = -1;
    end
    last_granted = -1;
    lookup_due = 0;
    lookup_grant = '0;
    first_bag_at = -1;
    first_end = -1;
    last_end = 0;
    jobs_posted = 0;
    jobs_ended = 0;
    rows_issued = 0;
    rows_retired = 0;
    tables[0] = '{
        base: 48'h0000_4000_0000,
        rows: 32'd1000,
        dim: 10'd16,
        fmt: FmtFp32,
        stride: 16'd64
    };
    tables[1] = '{
        base: 48'h0000_4100_0040,
        rows: 32'd5000,
        dim: 10'd128,
        fmt: FmtBf16,
        stride: 16'd256
    };
    tables[2] = '{
        base: 48'h0000_4200_0000,
        rows: 32'd300,
        dim: 10'd64,
        fmt: FmtInt8,
        stride: 16'd128
    };
    tables[3] = '{
        base: 48'h0000_4300_0000,
        rows: 32'd70000,
        dim: 10'd512,
        fmt: FmtInt4,
        stride: 16'd320
    };
    tables[4] = '{
        base: 48'h0000_4400_0000,
        rows: 32'd10,
        dim: 10'd8,
        fmt: FmtFp16,
        stride: 16'd64
    };
    tables[5] = '{
        base: 48'hffff_f000_0000,
        rows: 32'hffff_fff0,
        dim: 10'd512,
        fmt: FmtFp32,
        stride: 16'd2048
    };
    tables[6] = '{
        base: 48'h0000_4600_0000,
        rows: 32'd100,
        dim: 10'd32,
        fmt: FmtFp32,
        stride: 16'd64
    };
    tables[7] = '{
        base: 48'h0000_7000_0000,
        rows: 32'd50,
        dim: 10'd16,
        fmt: FmtFp32,
        stride: 16'd64
    };
    for (int t = 0; t < TbCfg.num_tables; t++) versions[t] = 32'(t * 100);
    for (int q = 0; q < MaxQueues; q++) begin
      queue_cfg[q] = '0;
      queue_cfg[q].enable = 1;
      queue_cfg[q].ring_log2 = 4'(RingLog2);
      queue_cfg[q].ring_base = RingArea + 48'(q * 'h1000);
      producer[q] = 0;
      consumer[q] = 0;
      active[q] = null;
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int s = 0; s < Slots; s++) begin
        slot_busy[p][s] = 0;
        granted[p][s] = -1;
        parked[p][s] = 0;
      end
      window_rows_used[p]  = 0;
      window_beats_used[p] = 0;
    end
    grant_valid = 0;
    grant = '0;
    job_pending = '0;
    queue_consumer = '0;
    aux_req_ready = '0;
    aux_beat_valid = '0;
    aux_beat = '0;
    issue_ready = '0;
    retire_ready = '0;
    park_valid = '0;
    park_slot = '0;
    unpark_valid = '0;
    unpark_slot = '0;
    head_valid = '0;
    head = '0;
    window_release_valid = '0;
    window_release_beats = '0;
    job_end_ready = 0;
    job_end_room = '0;
    rst_n = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1;

    // directed: one job of each kind on its own queue
    queue_job(make_job(0, FaultNone, 6, 20));
    queue_job(make_job(1, FaultAbort, 6, 20));
    queue_job(make_job(2, FaultIndexRead, 6, 20));
    queue_job(make_job(3, FaultWeightRead, 6, 20));
    queue_job(make_job(4, FaultOffsetRead, 6, 20));
    queue_job(make_job(5, FaultBadOffsets, 6, 20));
    queue_job(make_job(6, FaultDescRead, 6, 20));
    queue_job(make_job(7, FaultBadFields, 6, 20));
    queue_job(make_job(8, FaultBadTable, 6, 20));
    queue_job(make_job(9, FaultShape, 6, 20));
    queue_job(make_job(10, FaultHuge, 3, 10));
    queue_job(make_job(11, FaultNone, 0, 0));
    queue_job(make_job(12, FaultNone, 3, 300));
    run_until_idle(400000);

    // directed gradient jobs, one of each kind
    queue_job(make_job(0, FaultNone, 8, 20, 1));
    queue_job(make_job(1, FaultAbort, 8, 20, 1));
    queue_job(make_job(2, FaultIndexRead, 6, 20, 1));
    queue_job(make_job(3, FaultWeightRead, 6, 20, 1));
    queue_job(make_job(4, FaultRowsRead, 6, 20, 1));
    queue_job(make_job(5, FaultBadOffsets, 6, 20, 1));
    queue_job(make_job(6, FaultQuant, 6, 20, 1));
    queue_job(make_job(7, FaultBadFields, 6, 20, 1));
    queue_job(make_job(8, FaultBadTable, 6, 20, 1));
    queue_job(make_job(9, FaultShape, 6, 20, 1));
    queue_job(make_job(10, FaultHuge, 3, 10, 1));
    queue_job(make_job(11, FaultNone, 0, 0, 1));
    run_until_idle(400000);
    for (int variant = 0; variant < 2; variant++) begin
      job_c job;
      job = make_job(13, FaultShape, 6, 20, 1);
      job.shape_fmt = variant == 1;
      queue_job(job);
      run_until_idle(400000);
    end

    // jobs that stop on their descriptor at a bag with no rows, after a commit that leaves the
    // table's descriptor not valid, and on tables that the build lacks; queue 0 is the one that
    // snap_table names while no grant is driven
    for (int variant = 0; variant < 10; variant++) begin
      job_c job;
      bit grad = variant % 2 == 1;
      case (variant / 2)
        0, 1: begin
          job = make_job(0, FaultShape, 6, 20, grad, 0, 0, 1);
          job.shape_invalid = variant / 2 == 0;
        end
        2: job = make_job(0, FaultShape, 6, 20, grad, 0, 0, variant == 5);
        3: job = make_job(0, grad ? FaultQuant : FaultBadTable, 6, 20, grad, 0, 0, 1);
        default: begin
          job = make_job(0, FaultNone, 6, 20, grad);
          job.table_id = TbCfg.num_tables + $urandom % (64 - TbCfg.num_tables);
        end
      endcase
      if (job.fault == FaultShape) job.shape_fmt = grad && !job.shape_invalid;
      queue_job(job);
      run_until_idle(400000);
    end

    // a gradient segment of 70,000 entries, so its sequence numbers wrap
    begin
      int issued_before = rows_issued;
      queue_job(make_job(14, FaultNone, 3, 4, 1, 0, LongSegmentRows));
      run_until_idle(LongSegmentLimit);
      if (rows_issued - issued_before < LongSegmentRows) fail("long segment not issued whole");
    end

    // one-bag jobs back to back on one queue at a fixed memory latency; the descriptor read of
    // a job must hide behind the offset and index reads of the job before it
    begin
      real per_job;
      steady = 1;
      backpressure = 0;
      for (int i = 0; i < StreamJobs; i++) queue_job(make_job(0, FaultNone, 1, 4, 0, 1));
      first_end = -1;
      run_until_idle(400000);
      per_job = real'(last_end - first_end) / real'(StreamJobs - 1);
      $display("tb_mrb_fetch: one-bag job stream, %0d jobs, latency %0d, %.1f cycles per job",
               StreamJobs, StreamLatency, per_job);
      if (per_job > 2.5 * StreamLatency) fail("descriptor read not hidden behind the job before");
      steady = 0;
      backpressure = 30;
    end

    // one-bag jobs at the full latency; the first offsets of a job are read while the job
    // before it runs
    begin
      real per_job;
      steady = 1;
      backpressure = 0;
      stream_latency = PrefetchLatency;
      for (int i = 0; i < PrefetchJobs; i++) queue_job(make_job(0, FaultNone, 1, 1, 0, 1));
      first_end = -1;
      run_until_idle(2000000);
      per_job = real'(last_end - first_end) / real'(PrefetchJobs - 1);
      $display("tb_mrb_fetch: one-bag job stream, %0d jobs, latency %0d, %.1f cycles per job",
               PrefetchJobs, PrefetchLatency, per_job);
      steady = 0;
      backpressure = 30;
      stream_latency = StreamLatency;
    end

    // dispatch rate of one queue, lookup bags and gradient segments of one entry and lookup
    // bags of 32 rows
    begin
      real lookup_rate;
      real grad_rate;
      real wide_rate;
      steady_run(make_job(0, FaultNone, RateBags, 1, 0, 1), RateLatency);
      lookup_rate = bag_rate();
      steady_run(make_job(0, FaultNone, RateBags, 1, 1, 1), RateLatency);
      grad_rate = bag_rate();
      steady_run(make_job(0, FaultNone, RateBags / 4, 32, 0, 1), RateLatency);
      wide_rate = bag_rate();
      $display("tb_mrb_fetch: one queue, %0d bags of one entry, %.3f lookup and %.3f gradient bags per cycle",
               RateBags, lookup_rate, grad_rate);
      $display("tb_mrb_fetch: one queue, %0d bags of 32 rows, %.3f bags and %.2f rows per cycle",
               RateBags / 4, wide_rate, 32.0 * wide_rate);
    end

    // A bag of 64 rows on pipe 0 fills the output queue while issue waits, and its slot is then
    // parked until a one-bag job of queue 1 on the same pipe has ended. The rows already picked
    // leave, so queue 1's rows find output credits.
    begin
      int slot = -1;
      job_c hot;
      int hot_ends;
      int other_ends;
      int issued_before;
      longint start;
      steady = 1;
      backpressure = 0;
      grant_pipe = 0;
      issue_stall[0] = 1;
      hot = make_job(0, FaultNone, 1, 64, 0, 1);
      queue_job(hot);
      start = cycle;
      while (cycle - start < 3000) begin
        @(negedge clk);
        drive();
        #1;
        sample ();
        advance_models();
      end
      for (int s = 0; s < Slots; s++) begin
        if (slot_busy[0][s] && slots[0][s] != null && slots[0][s].job == hot) slot = s;
      end
      if (slot < 0) fail("parked bag case: the bag of queue 0 has no slot on pipe 0");
      held_park[0] = slot;
      issued_before = parked_issues;
      hot_ends = queue_ends[0];
      other_ends = queue_ends[1];
      repeat (3) begin
        @(negedge clk);
        drive();
        #1;
        sample ();
        advance_models();
      end
      issue_stall[0] = 0;
      queue_job(make_job(1, FaultNone, 1, 4, 0, 1));
      start = cycle;
      while (queue_ends[1] == other_ends) begin
        @(negedge clk);
        drive();
        #1;
        sample ();
        advance_models();
        if (cycle - start > 5000) fail("parked bag case: queue 1 waits for the unpark of queue 0");
      end
      if (!parked[0][slot]) fail("parked bag case: queue 0's slot was unparked");
      if (queue_ends[0] != hot_ends) fail("parked bag case: queue 0's job ended while parked");
      $display("tb_mrb_fetch: parked bag case, %0d rows of the parked slot issued after its park, queue 1 done in %0d cycles",
               parked_issues - issued_before, cycle - start);
      if (parked_issues - issued_before == 0) fail("parked bag case: no row was waiting at the park");
      held_park[0] = -1;
      grant_pipe = -1;
      run_until_idle(400000);
      steady = 0;
      backpressure = 30;
    end

    // Queue 2 ends a job while mrb_out has no room for its job end, and queue 5 then ends a job.
    // The end of queue 5 must be taken while that of queue 2 waits.
    begin
      job_c held;
      int held_ends;
      int other_ends;
      longint start;
      steady = 1;
      backpressure = 0;
      end_withheld[2] = 1;
      held_ends = queue_ends[2];
      other_ends = queue_ends[5];
      held = make_job(2, FaultNone, 2, 4, 0, 1);
      queue_job(held);
      start = cycle;
      forever begin
        bit busy;
        run_cycles(1);
        busy = 0;
        for (int p = 0; p < NumPorts; p++) begin
          for (int s = 0; s < Slots; s++) begin
            if (slot_busy[p][s] && (slots[p][s] == null || slots[p][s].job == held)) busy = 1;
          end
        end
        if (held.bags_seen == int'(held.num_bags) && !busy) break;
        if (cycle - start > 5000) fail("held job end case: the job of queue 2 did not finish");
      end
      run_cycles(50);
      queue_job(make_job(5, FaultNone, 1, 4, 0, 1));
      start = cycle;
      while (queue_ends[5] == other_ends) begin
        run_cycles(1);
        if (cycle - start > 5000)
          fail("held job end case: queue 5 waits behind the job end of queue 2");
      end
      if (queue_ends[2] != held_ends) fail("held job end case: queue 2 ended without room");
      $display("tb_mrb_fetch: held job end case, queue 5 done in %0d cycles beside the held end of queue 2",
               cycle - start);
      end_withheld[2] = 0;
      run_until_idle(400000);
      if (queue_ends[2] != held_ends + 1) fail("held job end case: queue 2 did not end after room");
      steady = 0;
      backpressure = 30;
    end

    // random traffic on every queue
    for (int i = 0; i < 160; i++) begin
      queue_job(make_job($urandom % MaxQueues, random_fault(), 12, 40, $urandom % 3 == 0));
    end
    run_until_idle(2000000);

    // long jobs with short bags on every queue under heavy port backpressure, so offset and
    // segment row reads wait while other streams of the same port free a buffer or stop
    backpressure = 70;
    for (int i = 0; i < 3; i++) begin
      for (int q = 0; q < MaxQueues; q++) begin
        queue_job(make_job(q, i == 0 ? FaultNone : random_fault(), 80, 2, q % 4 != 3));
      end
    end
    run_until_idle(2000000);
    backpressure = 30;

    // reset in mid traffic, then a job pending in the first cycle after reset
    for (int i = 0; i < 60; i++) begin
      queue_job(make_job($urandom % MaxQueues, random_fault(), 10, 30, $urandom % 3 == 0));
    end
    repeat (1500) begin
      @(negedge clk);
      drive();
      #1;
      sample ();
      advance_models();
    end
    rst_n = 0;
    reset_models();
    grant_valid = 0;
    aux_beat_valid = '0;
    park_valid = '0;
    unpark_valid = '0;
    head_valid = '0;
    window_release_valid = '0;
    repeat (3) @(negedge clk);
    queue_job(make_job(3, FaultNone, 4, 16));
    for (int q = 0; q < MaxQueues; q++) begin
      while (to_post[q].size() != 0) post_job(to_post[q].pop_front());
      job_pending[q] = producer[q] != consumer[q];
      queue_consumer[q] = ring_idx_t'(consumer[q]);
    end
    rst_n = 1;
    backpressure = 10;
    for (int i = 0; i < 80; i++) begin
      queue_job(make_job($urandom % MaxQueues, random_fault(), 12, 40, $urandom % 3 == 0));
    end
    run_until_idle(2000000);

    // every dispatched bag must drain completely
    repeat (500) begin
      @(negedge clk);
      drive();
      #1;
      sample ();
      advance_models();
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int s = 0; s < Slots; s++) begin
        if (slot_busy[p][s])
          fail($sformatf(
               "bag %0d on pipe %0d slot %0d has %0d of %0d rows",
               slots[p][s].bag,
               p,
               s,
               slots[p][s].accounted,
               slots[p][s].rows
               ));
      end
    end
    if (rows_issued == 0 || rows_retired == 0) fail("no traffic");
    if (grad_bags == 0 || skipped_segments == 0) fail("no gradient traffic");
    if (!errors_seen.exists(
            int'(ErrIndexRange)
        ) || !errors_seen.exists(
            int'(ErrIndexRead)
        ) || !errors_seen.exists(
            int'(ErrBadOffsets)
        ) || !errors_seen.exists(
            int'(ErrShapeChange)
        ))
      fail("error kinds not covered");
    $display(
        "tb_mrb_fetch: %0d jobs, %0d gradient bags (%0d skipped), %0d rows issued, %0d rows retired, %0d cycles",
        jobs_ended, grad_bags, skipped_segments, rows_issued, rows_retired, cycle);
    $display("PASS tb_mrb_fetch");
    $finish;
  end

  // The unit's own table unit watches the dispatch snapshots at the bench's eight tables, so a
  // queue holding a job on an absent table meets its checks. Each take is released two cycles
  // later, when its count entry is known.
  tbl_snapshot_t watch_snap;
  logic watch_taken_q;

  mrb_tblver #(
      .Cfg(TbCfg)
  ) u_tblver_watch (
      .clk                (clk),
      .rst_n              (rst_n),
      .stage_valid        (1'b0),
      .stage_table        ('0),
      .stage_desc         ('0),
      .commit_valid       (1'b0),
      .commit_table       ('0),
      .commit_ready       (),
      .commit_ack         (),
      .commit_ack_table   (),
      .commit_version     (),
      .info_table         ('0),
      .info_version       (),
      .info_retired       (),
      .info_desc          (),
      .retire_event       (),
      .snap_table         (snap_table),
      .snap               (watch_snap),
      .snap_usable        (),
      .snap_take          (snap_take),
      .count_release_valid({1'b0, watch_taken_q}),
      .count_release_idx  ({count_idx_t'(0), watch_snap.count_idx}),
      .mark_table         ('0),
      .mark_version       ()
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) watch_taken_q <= 1'b0;
    else watch_taken_q <= snap_take;
  end

  // snapshot from the testbench tables, registered as the unit's
  always @(posedge clk) begin
    snap <= '0;
    snap_usable <= 1'b0;
    if (int'(snap_table) < TbCfg.num_tables) begin
      snap.desc <= tables[snap_table];
      snap_usable <= desc_ok(tables[snap_table]);
      snap.version <= versions[snap_table];
      snap.count_idx <= count_idx_t'(snap_table * 3);
    end
  end

endmodule

module tb_mrb_fetch_slots;

  import mrb_pkg::*;
  import mrb_fetch_pkg::*;

  localparam mrb_cfg_t Cfg = MrbDefaultCfg;
  localparam int Slots = Cfg.slots_per_pipe;
  localparam int OutEntries = 8;
  localparam int Latency = 400;
  localparam int TableRows = 1 << 24;
  localparam int RowStride = 64;
  localparam int BigRows = 65535;
  localparam logic [47:0] TableBase = 48'h0000_8000_0000;
  localparam logic [47:0] ArrayArea = 48'h0000_1000_0000;
  localparam int ArraySpan = 1 << 20;
  localparam real MinLoneRate = 0.95;
  localparam int FirstReadBound = 400;

  class bag_c;
    int slot;
    int rows;
    bit idx64;
    bit wsum;
    oor_policy_e oor;
    logic [7:0] job;
    logic [47:0] index_addr;
    logic [47:0] weight_addr;
    longint index[];
    logic [31:0] weight[];
    bit accounted[];
    int done_rows;
    bit may_poison;
    longint start_cycle;
    longint first_read;
    longint end_cycle;
  endclass

  logic clk;
  logic rst_n;

  logic init_valid;
  slot_init_t init;
  logic [NumPorts-1:0] poison_valid;
  stop_event_t [NumPorts-1:0] poison;
  logic req_valid;
  aux_req_t req;
  logic req_take;
  logic beat_valid;
  logic [7:0] beat_payload;
  logic beat_error;
  data_t beat_data;
  logic pick_valid;
  pick_t pick;
  logic [1:0] output_free;
  logic issue_valid;
  row_req_t issue;
  logic issue_ready;
  logic retire_valid;
  row_retire_t retire;
  logic retire_ready;
  logic window_return_valid;
  beat_count_t window_return_beats;
  logic stop_valid;
  stop_event_t stop;
  logic issued_valid;
  queue_t issued_queue;
  logic header_valid;
  bag_ctx_t header;

  mrb_fetch_slots #(
      .Cfg       (Cfg),
      .OutEntries(OutEntries)
  ) u_slots (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_valid          (init_valid),
      .init                (init),
      .poison_valid        (poison_valid),
      .poison              (poison),
      .park_valid          (1'b0),
      .park_slot           ('0),
      .unpark_valid        (1'b0),
      .unpark_slot         ('0),
      .head_valid          (1'b0),
      .head                ('0),
      .window_release_valid(1'b0),
      .window_release_beats('0),
      .window_return_valid (window_return_valid),
      .window_return_beats (window_return_beats),
      .req_valid           (req_valid),
      .req                 (req),
      .req_take            (req_take),
      .beat_valid          (beat_valid),
      .beat_payload        (beat_payload),
      .beat_error          (beat_error),
      .pick_valid          (pick_valid),
      .pick                (pick),
      .output_free         (output_free),
      .sent_valid          (1'b0),
      .sent_slot           ('0)
  );

  mrb_fetch_issue #(
      .Cfg       (Cfg),
      .OutEntries(OutEntries)
  ) u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_valid         (init_valid),
      .init               (init),
      .beat_valid         (beat_valid),
      .beat_payload       (beat_payload),
      .beat_data          (beat_data),
      .pick_valid         (pick_valid),
      .pick               (pick),
      .issue_valid        (issue_valid),
      .issue              (issue),
      .issue_ready        (issue_ready),
      .retire_valid       (retire_valid),
      .retire             (retire),
      .retire_ready       (retire_ready),
      .output_free        (output_free),
      .window_return_valid(window_return_valid),
      .window_return_beats(window_return_beats),
      .stop_valid         (stop_valid),
      .stop               (stop),
      .issued_valid       (issued_valid),
      .issued_queue       (issued_queue),
      .header_valid       (header_valid),
      .header             (header),
      .header_take        (1'b0)
  );

  assign poison_valid = {1'b0, stop_valid};
  assign poison = {$bits(stop_event_t)'(0), stop};

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint cycle;
  int errors;
  int issue_bias;
  int take_bias;
  int jitter;
  int error_rate;
  bag_c live_bag[Slots];
  int generation[Slots];
  longint issued_rows;
  longint retired_rows;
  longint poison_runs;
  longint bypass_picks;

  always @(posedge clk) cycle <= cycle + 1;

  // picks made on the chunk behind the head, before the pool has moved it up
  always @(posedge clk) begin
    if (rst_n && u_slots.pick_fire && (u_slots.index_bypass[u_slots.pick_index] ||
                                       u_slots.weight_bypass[u_slots.pick_index])) begin
      bypass_picks++;
    end
  end

  // memory model of the aux port
  typedef struct {
    logic [9:0] tag;
    logic [47:0] addr;
    longint ready_at;
  } read_t;

  data_t memory[longint];
  bit bad_line[longint];
  read_t reads[$];
  logic accept_q;

  assign req_take = req_valid && accept_q;

  function automatic logic [31:0] word_of(logic [47:0] addr);
    data_t  line;
    longint key = longint'(addr >> 6);
    line = memory.exists(key) ? memory[key] : '0;
    return line[addr[5:2]*32+:32];
  endfunction

  function automatic void store_word(logic [47:0] addr, logic [31:0] value);
    longint key = longint'(addr >> 6);
    data_t  line = memory.exists(key) ? memory[key] : '0;
    line[addr[5:2]*32+:32] = value;
    memory[key] = line;
  endfunction

  always @(posedge clk) begin
    int pick_at;
    accept_q <= $urandom_range(99) < take_bias;
    if (req_valid && req_take) begin
      read_t read;
      tag_kind_e kind;
      bag_c owner;
      kind = tag_kind_e'(req.tag[9:8]);
      if (kind != TagIndex && kind != TagWeight || req.beats != 3'd1 || req.addr[5:0] != '0) begin
        $display("FAIL aux read: tag %h beats %0d addr %h", req.tag, req.beats, req.addr);
        errors++;
      end
      owner = live_bag[int'((req.addr-ArrayArea)/(2*ArraySpan))/4];
      if (owner != null && owner.first_read < 0) owner.first_read = cycle;
      read.tag = req.tag;
      read.addr = req.addr;
      read.ready_at = cycle + Latency + (jitter > 0 ? $urandom_range(jitter) : 0);
      reads.push_back(read);
    end
    beat_valid <= 1'b0;
    pick_at = -1;
    for (int i = 0; i < reads.size(); i++) begin
      if (reads[i].ready_at <= cycle) begin
        pick_at = i;
        break;
      end
    end
    if (pick_at >= 0) begin
      longint key;
      key = longint'(reads[pick_at].addr >> 6);
      beat_valid <= 1'b1;
      beat_payload <= reads[pick_at].tag[7:0];
      beat_error <= bad_line.exists(key);
      beat_data <= memory.exists(key) ? memory[key] : '0;
      reads.delete(pick_at);
    end
  end

  // scoreboard
  function automatic void account(bag_c bag, int seq, string what);
    if (seq >= bag.rows || bag.accounted[seq]) begin
      $display("FAIL slot %0d: %s at seq %0d of %0d rows accounted twice or out of the bag",
               bag.slot, what, seq, bag.rows);
      errors++;
      return;
    end
    bag.accounted[seq] = 1'b1;
    bag.done_rows++;
    if (bag.done_rows == bag.rows) bag.end_cycle = cycle;
  endfunction

  function automatic bit line_bad(logic [47:0] addr);
    return bad_line.exists(longint'(addr >> 6));
  endfunction

  function automatic bit row_in_range(bag_c bag, int seq);
    return bag.index[seq] >= 0 && bag.index[seq] < TableRows;
  endfunction

  always @(posedge clk) begin
    issue_ready  <= $urandom_range(99) < issue_bias;
    retire_ready <= $urandom_range(99) < issue_bias;
    if (rst_n && issue_valid && issue_ready) begin
      bag_c bag;
      int seq;
      logic [47:0] want_addr;
      logic [31:0] want_weight;
      bag = live_bag[issue.slot[5:0]];
      seq = int'(issue.seq);
      if (bag == null) begin
        $display("FAIL row issued for idle slot %0d", issue.slot);
        errors++;
      end else begin
        want_addr   = TableBase + 48'(bag.index[seq]) * RowStride;
        want_weight = bag.wsum ? bag.weight[seq] : WeightOne;
        if (!row_in_range(
                bag, seq
            ) || issue.row != 32'(bag.index[seq]) || issue.addr != want_addr || issue.weight !=
                want_weight || issue.beats != 6'd1 || issue.reserved || issue.direct) begin
          $display(
              "FAIL slot %0d seq %0d: row %0d addr %h weight %h, expected row %0d addr %h weight %h",
              bag.slot, seq, issue.row, issue.addr, issue.weight, bag.index[seq], want_addr,
              want_weight);
          errors++;
        end
        if (line_bad(
                bag.index_addr + 48'(seq << (bag.idx64 ? 3 : 2))
            ) || (bag.wsum && line_bad(
                bag.weight_addr + 48'(seq * 4)
            ))) begin
          $display("FAIL slot %0d seq %0d issued from a chunk that returned an error", bag.slot,
                   seq);
          errors++;
        end
        account(bag, seq, "row");
        issued_rows++;
      end
    end
    if (rst_n && retire_valid && retire_ready) begin
      bag_c bag;
      bag = live_bag[retire.slot[5:0]];
      if (retire.kind == RetirePoison && retire.count > 1) poison_runs++;
      if (bag == null) begin
        $display("FAIL retire for idle slot %0d", retire.slot);
        errors++;
      end else begin
        for (int i = 0; i < int'(retire.count); i++) begin
          int seq;
          retire_kind_e want;
          seq = int'(retire.seq) + i;
          if (retire.kind != RetirePoison) begin
            want = bag.oor == OorZero ? RetireZero : RetireSkip;
            if (retire.count != 1 || row_in_range(bag, seq) || retire.kind != want) begin
              $display("FAIL slot %0d seq %0d: retire kind %0d count %0d", bag.slot, seq,
                       retire.kind, retire.count);
              errors++;
            end
          end else if (!bag.may_poison) begin
            $display("FAIL slot %0d seq %0d: poisoned without an error", bag.slot, seq);
            errors++;
          end
          account(bag, seq, "retire");
          retired_rows++;
        end
      end
    end
  end

  // bags, at a random line offset unless one is given
  function automatic bag_c make_bag(int slot, int rows, bit idx64, bit wsum, oor_policy_e oor,
                                    int bad_rows, bit errors_on, int line_offset = -1);
    bag_c bag = new();
    int shift = idx64 ? 3 : 2;
    logic [47:0] area = ArrayArea + 48'(slot * 4 + generation[slot] % 4) * ArraySpan * 2;
    bag.slot = slot;
    bag.rows = rows;
    bag.idx64 = idx64;
    bag.wsum = wsum;
    bag.oor = oor;
    bag.job = 8'({generation[slot][1:0], 6'(slot)});
    bag.index_addr = area + 48'($urandom_range(255) * 4 & (idx64 ? 'h3f8 : 'h3fc));
    bag.weight_addr = area + ArraySpan + 48'($urandom_range(255) * 4);
    if (line_offset >= 0) begin
      bag.index_addr  = area + 48'($urandom_range(15) * 64 + line_offset);
      bag.weight_addr = area + ArraySpan + 48'($urandom_range(15) * 64 + line_offset);
    end
    bag.index = new[rows];
    bag.weight = new[rows];
    bag.accounted = new[rows];
    bag.may_poison = 1'b0;
    bag.first_read = -1;
    for (int i = 0; i < rows; i++) begin
      logic [47:0] at = bag.index_addr + 48'(i << shift);
      bag.index[i] = (longint'(i) * 40503 + longint'(slot * 977 + generation[slot])) % TableRows;
      if (bad_rows > 0 && $urandom_range(999) < bad_rows) begin
        bag.index[i] = $urandom_range(1) ? longint'(TableRows) + $urandom_range(1000) : -1;
      end
      bag.weight[i] = $urandom;
      store_word(at, 32'(bag.index[i]));
      if (idx64) store_word(at + 4, 32'(bag.index[i] >>> 32));
      store_word(bag.weight_addr + 48'(i * 4), bag.weight[i]);
    end
    // one index or weight line in error, and every row from its chunk on may retire poisoned
    if (errors_on && rows > 0) begin
      int seq = $urandom_range(rows - 1);
      logic [47:0] line = (wsum && $urandom_range(
          1
      )) ? bag.weight_addr + 48'(seq * 4) : bag.index_addr + 48'(seq << shift);
      bad_line[longint'(line>>6)] = 1'b1;
      bag.may_poison = 1'b1;
    end
    if (oor == OorAbort) begin
      for (int i = 0; i < rows; i++) begin
        if (!row_in_range(bag, i)) begin
          bag.may_poison = 1'b1;
          break;
        end
      end
    end
    return bag;
  endfunction

  task automatic start_bag(bag_c bag);
    slot_init_t value = '0;
    value.slot = slot_t'(bag.slot);
    value.queue_id = '0;
    value.job = bag.job;
    value.bag = '0;
    value.rows = row_count_t'(bag.rows);
    value.index_addr = bag.index_addr;
    value.weight_addr = bag.weight_addr;
    value.idx64 = bag.idx64;
    value.wsum = bag.wsum;
    value.order = OrderArrival;
    value.oor = bag.oor;
    value.version = 32'd1;
    value.table_id = '0;
    value.desc.base = TableBase;
    value.desc.rows = row_t'(TableRows);
    value.desc.dim = 10'd16;
    value.desc.fmt = FmtFp32;
    value.desc.stride = stride_t'(RowStride);
    live_bag[bag.slot] = bag;
    bag.start_cycle = cycle + 1;
    if (bag.rows == 0) bag.end_cycle = cycle;
    @(negedge clk);
    init = value;
    init_valid = 1'b1;
    @(negedge clk);
    init_valid = 1'b0;
  endtask

  task automatic wait_idle(longint limit);
    longint start = cycle;
    forever begin
      bit busy = 1'b0;
      for (int s = 0; s < Slots; s++) begin
        if (live_bag[s] != null && live_bag[s].done_rows != live_bag[s].rows) busy = 1'b1;
      end
      if (!busy) break;
      if (cycle - start > limit) begin
        $display("FAIL time-out after %0d cycles", cycle - start);
        for (int s = 0; s < Slots; s++) begin
          if (live_bag[s] != null && live_bag[s].done_rows != live_bag[s].rows) begin
            $display("  slot %0d: %0d of %0d rows", s, live_bag[s].done_rows, live_bag[s].rows);
          end
        end
        errors++;
        $finish;
      end
      @(posedge clk);
    end
  endtask

  task automatic check_pools_returned();
    repeat (10) @(posedge clk);
    if (u_slots.u_index_pool.free_count_q != Cfg.index_chunks / 2 ||
        u_slots.u_weight_pool.free_count_q != Cfg.index_chunks / 2) begin
      $display("FAIL chunks not returned: %0d index and %0d weight chunks free of %0d",
               u_slots.u_index_pool.free_count_q, u_slots.u_weight_pool.free_count_q,
               Cfg.index_chunks / 2);
      errors++;
    end
  endtask

  // a bag with reads to make gets its first chunk within one round of the read arbiter
  task automatic retire_all();
    for (int s = 0; s < Slots; s++) begin
      if (live_bag[s] != null && live_bag[s].rows > 0 && !live_bag[s].may_poison &&
          (live_bag[s].first_read < 0 ||
           live_bag[s].first_read - live_bag[s].start_cycle > FirstReadBound)) begin
        $display("FAIL slot %0d: first index read %0d cycles after its bag started", s,
                 live_bag[s].first_read - live_bag[s].start_cycle);
        errors++;
      end
      if (live_bag[s] != null) generation[s]++;
      live_bag[s] = null;
    end
  endtask

  // one distinct-row bag alone at the full port rate
  task automatic lone_bag(bit idx64, bit wsum);
    bag_c bag;
    real  rate;
    issue_bias = 100;
    take_bias = 100;
    jitter = 0;
    bag = make_bag(5, BigRows, idx64, wsum, OorAbort, 0, 1'b0);
    start_bag(bag);
    wait_idle(2_000_000);
    rate = real'(bag.rows) / real'(bag.end_cycle - bag.start_cycle);
    $display("lone bag of %0d rows, %s indices%s: %0d cycles, %.3f rows per cycle", bag.rows,
             idx64 ? "int64" : "int32", wsum ? " with weights" : "",
             bag.end_cycle - bag.start_cycle, rate);
    if (rate < MinLoneRate) begin
      $display("FAIL lone bag ran at %.3f rows per cycle, below %.2f", rate, MinLoneRate);
      errors++;
    end
    retire_all();
  endtask

  // Short bags whose first index and weight lines hold one row each, one slot at a time, so
  // that one slot is picked in consecutive cycles across chunk edges.
  task automatic edges();
    issue_bias = 100;
    take_bias = 100;
    jitter = 0;
    for (int shape = 0; shape < 4; shape++) begin
      bit idx64 = shape[0];
      bit wsum = shape[1];
      for (int rows = 1; rows <= 20; rows++) begin
        start_bag(make_bag(9, rows, idx64, wsum, OorAbort, 0, 1'b0, idx64 ? 56 : 60));
        wait_idle(2_000);
        check_pools_returned();
        retire_all();
      end
    end
  endtask

  // every slot busy, one large bag among many small ones, random latency and stalls
  task automatic crowd(int rounds, int bad_rows, int error_bags);
    issue_bias = 70;
    take_bias = 80;
    jitter = 300;
    for (int round = 0; round < rounds; round++) begin
      for (int s = 0; s < Slots; s++) begin
        int rows = $urandom_range(9) == 0 ? $urandom_range(3000, 600) : $urandom_range(40);
        oor_policy_e oor = oor_policy_e'($urandom_range(2));
        bit with_error = $urandom_range(99) < error_bags;
        start_bag(make_bag(s, rows, 1'($urandom), 1'($urandom), oor, bad_rows, with_error));
        if ($urandom_range(3) == 0) @(negedge clk);
      end
      wait_idle(400_000);
      check_pools_returned();
      bad_line.delete();
      retire_all();
    end
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    issued_rows = 0;
    retired_rows = 0;
    poison_runs = 0;
    bypass_picks = 0;
    rst_n = 1'b0;
    init_valid = 1'b0;
    init = '0;
    beat_valid = 1'b0;
    beat_payload = '0;
    beat_error = 1'b0;
    beat_data = '0;
    issue_ready = 1'b0;
    retire_ready = 1'b0;
    accept_q = 1'b0;
    issue_bias = 100;
    take_bias = 100;
    jitter = 0;
    for (int s = 0; s < Slots; s++) generation[s] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    lone_bag(1'b0, 1'b0);
    lone_bag(1'b1, 1'b1);
    edges();
    crowd(3, 0, 0);
    crowd(3, 20, 0);
    crowd(4, 10, 25);
    lone_bag(1'b0, 1'b1);

    $display("%0d rows issued, %0d retired, %0d poisoned runs, %0d picks behind the head",
             issued_rows, retired_rows, poison_runs, bypass_picks);
    if (bypass_picks == 0) begin
      $display("FAIL no pick was made on the chunk behind the head");
      errors++;
    end
    if (errors == 0) $display("PASS tb_mrb_fetch_slots");
    else $display("FAIL tb_mrb_fetch_slots: %0d errors", errors);
    $finish;
  end

endmodule

module tb_mrb_cache;
  import mrb_pkg::*;
  import mrb_cache_pkg::base_set;
  import mrb_cache_pkg::line_tag_t;

  // a small cache so that hot rows collide, evict and merge
  localparam mrb_cfg_t Cfg = '{
      num_tables: 64,
      num_queues: 16,
      read_ids: 256,
      max_burst_beats: 4,
      slots_per_pipe: 64,
      queue_slot_cap: 128,
      window_rows: 64,
      window_beats: 256,
      dedup_entries: 16,
      cache_sets: 32,
      cache_ways: 8,
      cache_banks: 8,
      mshrs: 16,
      miss_filter: 4,
      row_locks: 128,
      hold_entries: 160,
      count_entries: 192,
      index_chunks: 256,
      input_fifo_beats: 16,
      write_ids: 64,
      optim_rows: 128,
      optim_beats: 1024
  };

  localparam int unsigned Tables = 4;
  localparam int unsigned Rows = 48;
  localparam int unsigned HotRows = 3;
  // directed tests search this many rows for ones that share a set
  localparam int unsigned SpanRows = 1024;
  localparam int unsigned Versions = 256;
  localparam int unsigned MaxOutstanding = 48;
  localparam int unsigned TargetRequests = 150000;
  localparam int unsigned CycleLimit = 1_500_000;
  localparam int unsigned HangLimit = 20_000;
  localparam version_t FirstVersion = 32'hffff_fff0;
  localparam int unsigned SetWidth = $clog2(Cfg.cache_sets);
  localparam int unsigned DirectedLimit = 5000;
  localparam int unsigned HotSetRows = 6;
  localparam int unsigned HotSetRequests = 3000;
  localparam int unsigned HotSetOutstanding = 8;
  // eight ways hold the hot set, so only the first touches and allocations
  // of its rows may miss
  localparam int unsigned HotSetMinPercent = 95;
  // a release of a row of L lines, from its accepting cycle to inval_done
  localparam int unsigned InvalFixedCycles = 4;
  localparam int unsigned Banks = Cfg.cache_banks;
  localparam int unsigned BankSets = Cfg.cache_sets / Cfg.cache_banks;

  typedef struct {
    int       id;
    int       pipe;
    table_t   table_id;
    version_t version;
    row_t     row;
    row_fmt_e fmt;
    dim_t     dim;
    int       gen;
    int       seen_gen;
    row_req_t req;
    int       next_beat;
    bit       error;
  } request_t;

  typedef struct {
    int        id;
    bit        fill;
    fill_idx_t fill_idx;
    addr_t     addr;
    int        gen;
    row_fmt_e  fmt;
    dim_t      dim;
    int        order[$];
    int        sent;
    longint    due;
    int        error_at;
  } response_t;

  `include "mrb_cache_dut.svh"

  // table model
  version_t current[Tables];
  version_t watermark[Tables];
  int live[Tables][Versions];
  row_fmt_e desc_fmt[Tables][Versions];
  dim_t desc_dim[Tables][Versions];
  int gen[Tables][SpanRows];
  int busy[Tables][SpanRows];
  bit locked[Tables][SpanRows];

  // requests and memory
  request_t pending[int];
  response_t responses[NumPorts][$];
  int next_seq[NumPorts];
  int outstanding[NumPorts];
  int stall[NumPorts];
  longint cycle;
  longint last_progress;
  int completed;
  int resets_done;
  int accepted_misses;
  bit inject_errors;

  // invalidation driver
  typedef enum {
    PatchIdle,
    PatchWait,
    PatchSend,
    PatchDone
  } patch_state_e;
  patch_state_e patch_state;
  table_t patch_table;
  int patch_row;
  bit patch_early;

  // coverage counters
  int count_hits;
  int count_misses;
  int count_fills;
  int count_followers;
  int count_replays;
  int count_dropped;
  int count_patches;
  int count_commits;
  int count_errors;
  int count_merged;
  int count_direct;
  int count_reserved_hits;

  int seed;

  // release figures
  int inval_cycles_max;
  int inval_cycles_sum;
  int inval_count;
  longint patch_accepted;

  // tag state, for the line check of a release
  line_tag_t tag_copy[Banks][Cfg.cache_ways][BankSets];

  for (genvar b = 0; b < Banks; b++) begin : g_tag_copy
    for (genvar w = 0; w < Cfg.cache_ways; w++) begin : g_way
      for (genvar a = 0; a < BankSets; a++) begin : g_addr
        assign tag_copy[b][w][a] = line_tag_t'(u_cache.u_tags.g_bank[b].g_way[w].u_ram.g_flops.memory_q[a]);
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_mark
    assign mark_version[p] = watermark[mark_table[p]%Tables];
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic int vindex(table_t t, version_t v);
    return int'((v - FirstVersion) % Versions);
  endfunction

  function automatic logic [31:0] mix(logic [31:0] a, logic [31:0] b);
    logic [31:0] x;
    x = a ^ (b * 32'h9e37_79b9);
    x = x ^ (x >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic data_t beat_content(addr_t addr, int g);
    data_t d;
    for (int w = 0; w < 16; w++) begin
      d[w*32+:32] = mix(addr[31:0] ^ {addr[47:32], 16'h0}, 32'(g * 131 + w + 1));
    end
    return d;
  endfunction

  function automatic int stride_of(row_fmt_e fmt, dim_t dim);
    return ((int'(row_bytes(fmt, dim)) + 63) / 64) * 64;
  endfunction

  function automatic addr_t row_addr(table_t t, version_t v, int r, row_fmt_e fmt, dim_t dim);
    return (addr_t'(t) << 40) | (addr_t'(vindex(t, v)) << 30) | addr_t'(r * stride_of(fmt, dim));
  endfunction

  function automatic logic [31:0] scale_bias(addr_t addr, int g, row_fmt_e fmt, dim_t dim);
    int bytes;
    data_t d;
    bytes = int'(row_data_bytes(fmt, dim));
    d = beat_content(addr + addr_t'((bytes / 64) * 64), g);
    return d[(bytes%64)*8+:32];
  endfunction

  task automatic fail(string reason);
    $display("FAIL tb_mrb_cache: %s", reason);
    $fatal(1);
  endtask

  function automatic row_fmt_e random_fmt();
    return row_fmt_e'($urandom_range(0, 4));
  endfunction

  function automatic dim_t random_dim();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick < 5) return dim_t'(8 * $urandom_range(1, 8));
    if (pick < 8) return dim_t'(8 * $urandom_range(9, 32));
    return dim_t'(8 * $urandom_range(33, 64));
  endfunction

  task automatic model_reset();
    pending.delete();
    for (int p = 0; p < NumPorts; p++) begin
      responses[p].delete();
      outstanding[p] = 0;
      stall[p] = 0;
    end
    for (int t = 0; t < Tables; t++) begin
      for (int v = 0; v < Versions; v++) live[t][v] = 0;
      for (int r = 0; r < SpanRows; r++) begin
        busy[t][r]   = 0;
        locked[t][r] = 1'b0;
      end
    end
    patch_state = PatchIdle;
  endtask

  function automatic request_t build_request(int p, table_t table_id, row_t row, bit direct = 1'b0,
                                             bit reserved = 1'b0);
    request_t q;
    q.pipe = p;
    q.table_id = table_id;
    q.row = row;
    q.version = current[q.table_id];
    q.fmt = desc_fmt[q.table_id][vindex(q.table_id, q.version)];
    q.dim = desc_dim[q.table_id][vindex(q.table_id, q.version)];
    q.gen = gen[q.table_id][q.row];
    q.seen_gen = -1;
    q.id = p * 65536 + next_seq[p];
    q.next_beat = 0;
    q.error = 1'b0;
    q.req.slot = slot_t'($urandom_range(0, 63));
    q.req.seq = seq_t'(next_seq[p]);
    q.req.table_id = q.table_id;
    q.req.version = q.version;
    q.req.row = q.row;
    q.req.addr = row_addr(q.table_id, q.version, int'(q.row), q.fmt, q.dim);
    q.req.fmt = q.fmt;
    q.req.dim = q.dim;
    q.req.beats = row_data_beats(q.fmt, q.dim);
    q.req.weight = $urandom();
    q.req.reserved = reserved;
    q.req.epoch = 1'($urandom_range(0, 1));
    q.req.direct = direct;
    return q;
  endfunction

  // a new request for pipe p, biased to a few hot rows per table
  function automatic request_t make_request(int p);
    table_t table_id;
    row_t row;
    int tries;
    tries = 0;
    do begin
      table_id = table_t'($urandom_range(0, Tables - 1));
      row = $urandom_range(0, 99) < 60 ? row_t'($urandom_range(0, HotRows - 1)) :
          row_t'($urandom_range(0, Rows - 1));
      tries++;
    end while (locked[table_id][row] && tries < 100);
    return build_request(p, table_id, row, $urandom_range(0, 19) == 0, 1'($urandom_range(0, 1)));
  endfunction

  task automatic check_beat(int p, pipe_beat_t beat, bit cached);
    int id;
    request_t q;
    data_t expect_data;
    logic [31:0] expect_sb;
    id = p * 65536 + int'(beat.seq);
    if (!pending.exists(id)) fail($sformatf("pipe %0d beat for unknown seq %0d", p, beat.seq));
    q = pending[id];
    if (beat.slot != q.req.slot) fail($sformatf("seq %0d slot mismatch", beat.seq));
    if (int'(beat.beat) != q.next_beat) begin
      fail($sformatf("seq %0d beat %0d, expected %0d", beat.seq, beat.beat, q.next_beat));
    end
    if (beat.weight != q.req.weight || beat.epoch != q.req.epoch) begin
      fail($sformatf("seq %0d weight or epoch mismatch", beat.seq));
    end
    if (beat.last != (q.next_beat == int'(q.req.beats) - 1))
      fail($sformatf("seq %0d last flag", beat.seq));
    if (beat.cached != cached) fail($sformatf("seq %0d cached flag", beat.seq));
    if (cached && q.req.direct) fail($sformatf("seq %0d direct row read from the cache", beat.seq));
    if (cached && beat.reserved != q.req.reserved) fail($sformatf("seq %0d reserved flag", beat.seq));
    if (cached && beat.reserved && q.next_beat == 0) count_reserved_hits++;
    if (cached && beat.error) fail($sformatf("seq %0d error on a hit", beat.seq));
    if (!beat.error) begin
      // a row patched while the request was in flight may be seen whole in
      // either version, never mixed
      if (q.seen_gen < 0) begin
        for (int g = q.gen; g <= gen[q.table_id][q.row]; g++) begin
          if (beat.data == beat_content(q.req.addr + addr_t'(64 * q.next_beat), g)) q.seen_gen = g;
        end
        if (q.seen_gen < 0) q.seen_gen = q.gen;
      end
      expect_data = beat_content(q.req.addr + addr_t'(64 * q.next_beat), q.seen_gen);
      if (beat.data != expect_data) begin
        fail($sformatf(
             "pipe %0d seq %0d t%0d v%0h r%0d beat %0d data mismatch (cached %0d)",
             p,
             beat.seq,
             q.table_id,
             q.version,
             q.row,
             beat.beat,
             cached
             ));
      end
      expect_sb = fmt_is_quant(q.fmt) ? scale_bias(q.req.addr, q.seen_gen, q.fmt, q.dim) : 32'h0;
      if ({beat.bias, beat.scale} != expect_sb) begin
        fail($sformatf("seq %0d scale or bias mismatch (cached %0d)", beat.seq, cached));
      end
    end
    q.next_beat++;
    last_progress = cycle;
    if (beat.last) begin
      pending.delete(id);
      outstanding[p]--;
      live[q.table_id][vindex(q.table_id, q.version)]--;
      busy[q.table_id][q.row]--;
      completed++;
    end else begin
      pending[id] = q;
    end
  endtask

  task automatic accept_miss(int p, mem_req_t m);
    int id;
    request_t q;
    response_t r;
    int sb;
    id = p * 65536 + int'(m.seq);
    if (!pending.exists(id)) fail($sformatf("pipe %0d miss for unknown seq %0d", p, m.seq));
    q = pending[id];
    if (m.addr != q.req.addr || m.fmt != q.fmt || m.dim != q.dim || m.beats != q.req.beats ||
        !m.deliver || m.slot != q.req.slot || m.weight != q.req.weight || m.epoch != q.req.epoch ||
        m.reserved != q.req.reserved) begin
      fail($sformatf("pipe %0d seq %0d miss request fields", p, m.seq));
    end
    if (q.req.direct) begin
      if (m.fill) fail($sformatf("pipe %0d seq %0d direct row allocated", p, m.seq));
      count_direct++;
    end
    if (m.fill && 32'(m.fill_idx) >= Cfg.dedup_entries) fail("fill index out of range");
    r.id = id;
    r.fill = m.fill;
    r.fill_idx = m.fill_idx;
    r.addr = m.addr;
    r.gen = gen[q.table_id][q.row];
    r.fmt = m.fmt;
    r.dim = m.dim;
    r.sent = 0;
    r.due = cycle + longint'($urandom_range(4, 80));
    r.error_at = inject_errors && $urandom_range(0, 99) < 3 ? $urandom_range(0, int'(m.beats) - 1) : -1;
    r.order.delete();
    if (fmt_is_quant(m.fmt)) begin
      sb = int'(row_data_bytes(m.fmt, m.dim)) / 64;
      r.order.push_back(sb);
    end
    for (int b = 0; b < int'(m.beats); b++) r.order.push_back(b);
    responses[p].push_back(r);
    accepted_misses++;
    if (m.fill) count_fills++;
  endtask

  // one beat per port per cycle, requests interleaved at random
  task automatic memory_cycle();
    for (int p = 0; p < NumPorts; p++) begin
      int ready_idx[$];
      fill_valid[p] <= 1'b0;
      for (int i = 0; i < responses[p].size(); i++) begin
        if (responses[p][i].due <= cycle) ready_idx.push_back(i);
      end
      if (ready_idx.size() != 0 && $urandom_range(0, 9) < 9) begin
        int i;
        int b;
        bit last;
        bit err;
        data_t d;
        response_t r;
        i = ready_idx[$urandom_range(0, ready_idx.size()-1)];
        r = responses[p][i];
        b = r.order[r.sent];
        last = r.sent == r.order.size() - 1;
        err = r.error_at >= 0 && b == r.error_at;
        d = beat_content(r.addr + addr_t'(64 * b), r.gen);
        if (r.fill) begin
          fill_valid[p] <= 1'b1;
          fill[p] <= '{
              fill_idx: r.fill_idx,
              beat: beat_idx_t'(b),
              last: last,
              error: err,
              data: d
          };
        end
        if (!(fmt_is_quant(r.fmt) && r.sent == 0)) begin
          pipe_beat_t pb;
          logic [31:0] sbv;
          sbv = fmt_is_quant(r.fmt) ? scale_bias(r.addr, r.gen, r.fmt, r.dim) : 32'h0;
          pb.slot = pending[r.id].req.slot;
          pb.seq = pending[r.id].req.seq;
          pb.beat = beat_idx_t'(b);
          pb.last = b == int'(pending[r.id].req.beats) - 1;
          pb.error = err || pending[r.id].error;
          pb.weight = pending[r.id].req.weight;
          pb.scale = sbv[15:0];
          pb.bias = sbv[31:16];
          pb.epoch = pending[r.id].req.epoch;
          pb.reserved = pending[r.id].req.reserved;
          pb.cached = 1'b0;
          pb.data = d;
          if (err) begin
            request_t q;
            q = pending[r.id];
            q.error = 1'b1;
            pending[r.id] = q;
            count_errors++;
          end
          check_beat(p, pb, 1'b0);
        end
        r.sent++;
        if (last) responses[p].delete(i);
        else responses[p][i] = r;
      end
    end
  endtask

  task automatic advance_watermarks();
    for (int t = 0; t < Tables; t++) begin
      if (watermark[t] != current[t] && live[t][vindex(table_t'(t), watermark[t])] == 0) begin
        watermark[t] = watermark[t] + 1;
      end
    end
  endtask

  task automatic patch_cycle();
    case (patch_state)
      PatchIdle: begin
        if ($urandom_range(0, 599) == 0) begin
          patch_table = table_t'($urandom_range(0, Tables - 1));
          patch_row = $urandom_range(0, 99) < 70 ? $urandom_range(0, HotRows - 1) :
              $urandom_range(0, Rows - 1);
          patch_early = $urandom_range(0, 9) < 3;
          // an early patch aims at a row whose allocating fill is still on its way
          if (patch_early) begin
            for (int p = 0; p < NumPorts; p++) begin
              foreach (responses[p][i]) begin
                if (responses[p][i].fill && pending.exists(responses[p][i].id)) begin
                  patch_table = pending[responses[p][i].id].table_id;
                  patch_row   = int'(pending[responses[p][i].id].row);
                end
              end
            end
          end
          locked[patch_table][patch_row] = 1'b1;
          patch_state = PatchWait;
        end
      end
      PatchWait: begin
        if (busy[patch_table][patch_row] == 0 || patch_early) begin
          gen[patch_table][patch_row]++;
          inval_valid <= 1'b1;
          inval <= '{table_id: patch_table, row: row_t'(patch_row)};
          patch_state = PatchSend;
        end
      end
      PatchSend: begin
        if (inval_valid && inval_ready) begin
          inval_valid <= 1'b0;
          patch_accepted = cycle;
          patch_state = PatchDone;
        end
      end
      default: begin
        if (inval_done) begin
          locked[patch_table][patch_row] = 1'b0;
          count_patches++;
          inval_count++;
          inval_cycles_sum += int'(cycle - patch_accepted + 1);
          if (int'(cycle - patch_accepted + 1) > inval_cycles_max) begin
            inval_cycles_max = int'(cycle - patch_accepted + 1);
          end
          patch_state = PatchIdle;
        end
      end
    endcase
  endtask

  task automatic drive_requests(bit allow);
    for (int p = 0; p < NumPorts; p++) begin
      if (req_valid[p] && req_ready[p]) req_valid[p] <= 1'b0;
      if ((!req_valid[p] || req_ready[p]) && allow && outstanding[p] < MaxOutstanding &&
          $urandom_range(
              0, 9
          ) < 8) begin
        request_t q;
        q = make_request(p);
        if (!locked[q.table_id][q.row]) begin
          pending[q.id] = q;
          next_seq[p]   = (next_seq[p] + 1) % 65536;
          outstanding[p]++;
          live[q.table_id][vindex(q.table_id, q.version)]++;
          busy[q.table_id][q.row]++;
          req_valid[p] <= 1'b1;
          req[p] <= q.req;
        end
      end
    end
  endtask

  task automatic drive_ready();
    for (int p = 0; p < NumPorts; p++) begin
      if (stall[p] > 0) begin
        stall[p]--;
        hit_ready[p] <= 1'b0;
      end else if ($urandom_range(0, 199) == 0) begin
        stall[p] = $urandom_range(20, 300);
        hit_ready[p] <= 1'b0;
      end else begin
        hit_ready[p] <= $urandom_range(0, 9) < 7;
      end
      miss_ready[p] <= $urandom_range(0, 9) < 8;
    end
  endtask

  task automatic commit_cycle();
    if ($urandom_range(0, 399) == 0) begin
      int t;
      t = $urandom_range(0, Tables - 1);
      if (vindex(table_t'(t), current[t] + 1) != vindex(table_t'(t), watermark[t])) begin
        current[t] = current[t] + 1;
        desc_fmt[t][vindex(table_t'(t), current[t])] = random_fmt();
        desc_dim[t][vindex(table_t'(t), current[t])] = random_dim();
        count_commits++;
      end
    end
  endtask

  // directed requests, one at a time with memory always ready
  task automatic directed_cycle();
    @(posedge clk);
    cycle++;
    for (int p = 0; p < NumPorts; p++) begin
      if (hit_valid[p] && hit_ready[p]) check_beat(p, hit[p], 1'b1);
      if (miss_valid[p] && miss_ready[p]) accept_miss(p, miss[p]);
      if (req_valid[p] && req_ready[p]) req_valid[p] <= 1'b0;
    end
    memory_cycle();
    advance_watermarks();
  endtask

  function automatic int start_request(int p, table_t table_id, row_t row, bit direct = 1'b0,
                                       bit reserved = 1'b0);
    request_t q;
    q = build_request(p, table_id, row, direct, reserved);
    pending[q.id] = q;
    next_seq[p] = (next_seq[p] + 1) % 65536;
    outstanding[p]++;
    live[q.table_id][vindex(q.table_id, q.version)]++;
    busy[q.table_id][q.row]++;
    req_valid[p] <= 1'b1;
    req[p] <= q.req;
    return q.id;
  endfunction

  task automatic directed_request(int p, table_t table_id, row_t row, output bit hit,
                                  input bit direct = 1'b0, input bit reserved = 1'b0);
    int id;
    int misses_before;
    longint start;
    id = start_request(p, table_id, row, direct, reserved);
    misses_before = accepted_misses;
    start = cycle;
    do directed_cycle(); while (pending.exists(id) && cycle - start < DirectedLimit);
    if (pending.exists(id)) fail($sformatf("directed t%0d r%0d on pipe %0d never completed", table_id, row, p));
    hit = accepted_misses == misses_before;

    // the allocating fill must reach the tags before the next request
    repeat (64) directed_cycle();
  endtask

  task automatic set_shape(table_t table_id, row_fmt_e fmt, dim_t dim);
    desc_fmt[table_id][vindex(table_id, current[table_id])] = fmt;
    desc_dim[table_id][vindex(table_id, current[table_id])] = dim;
  endtask

  // rows of one table whose first line falls in a given set
  task automatic rows_in_set(table_t table_id, int set, int count, ref row_t rows[$]);
    rows.delete();
    for (int r = 0; r < SpanRows && rows.size() < count; r++) begin
      if (int'(SetWidth'(base_set(table_id, row_t'(r), SetWidth))) == set) rows.push_back(row_t'(r));
    end
    if (rows.size() < count) fail($sformatf("fewer than %0d rows of table %0d in set %0d", count, table_id, set));
  endtask

  // touch, allocate, then hit
  task automatic install(int p, table_t table_id, row_t row);
    bit hit;
    directed_request(p, table_id, row, hit);
    directed_request(p, table_id, row, hit);
    directed_request(p, table_id, row, hit);
    if (!hit) fail($sformatf("t%0d r%0d not installed", table_id, row));
  endtask

  // Two rows of one set allocate through the same port. The second must take
  // a free way of the port's half, so the first row still hits afterwards.
  task automatic directed_victims();
    bit hit;
    inject_errors = 1'b0;
    hit_ready <= '1;
    miss_ready <= '1;
    for (int p = 0; p < NumPorts; p++) begin
      table_t table_id;
      row_t first;
      row_t second;
      table_id = table_t'(p);
      first = '0;
      second = '0;
      for (int r = 1; r < Rows && second == '0; r++) begin
        if (SetWidth'(base_set(table_id, row_t'(r), SetWidth)) ==
            SetWidth'(base_set(table_id, first, SetWidth))) begin
          second = row_t'(r);
        end
      end
      if (second == '0) fail("no two directed rows share a set");
      set_shape(table_id, FmtFp32, dim_t'(64));

      directed_request(p, table_id, first, hit);
      if (hit) fail($sformatf("pipe %0d cold row hit", p));
      directed_request(p, table_id, first, hit);
      directed_request(p, table_id, first, hit);
      if (!hit) fail($sformatf("pipe %0d row %0d did not allocate on its second touch", p, first));

      directed_request(p, table_id, second, hit);
      directed_request(p, table_id, second, hit);
      directed_request(p, table_id, second, hit);
      if (!hit) fail($sformatf("pipe %0d row %0d did not allocate on its second touch", p, second));
      directed_request(p, table_id, first, hit);
      if (!hit) begin
        fail($sformatf("pipe %0d row %0d was evicted by row %0d while its set had free ways", p, first,
                       second));
      end
    end
    inject_errors = 1'b1;
  endtask

  // Direct rows go to memory without allocation even when the row is
  // installed, and never follow a fill in flight. Hits carry reserved.
  task automatic directed_direct();
    bit hit;
    row_t rows[$];
    int id;
    longint start;
    inject_errors = 1'b0;
    hit_ready <= '1;
    miss_ready <= '1;
    set_shape(3, FmtInt8, dim_t'(128));
    rows_in_set(3, 3, 2, rows);
    install(0, 3, rows[0]);
    for (int p = 0; p < NumPorts; p++) begin
      directed_request(p, 3, rows[0], hit, 1'b1, 1'b1);
      if (hit) fail($sformatf("direct row hit on pipe %0d", p));
      directed_request(p, 3, rows[0], hit, 1'b0, 1'b1);
      if (!hit) fail($sformatf("installed row missed on pipe %0d after a direct read", p));
    end

    directed_request(0, 3, rows[1], hit);
    void'(start_request(0, 3, rows[1]));
    start = cycle;
    while (!alloc_valid[0]) begin
      directed_cycle();
      if (cycle - start > DirectedLimit) fail("directed allocation never seen");
    end
    id = start_request(1, 3, rows[1], 1'b1);
    start = cycle;
    do begin
      directed_cycle();
      if (merge_event[1]) fail("direct row became a follower");
    end while (pending.exists(id) && cycle - start < DirectedLimit);
    if (pending.exists(id)) fail("direct row never completed");
    repeat (64) directed_cycle();
    if (count_direct != 3) fail($sformatf("%0d direct rows fetched, expected 3", count_direct));
    if (count_reserved_hits < 2) fail("reserved hits not seen");
    inject_errors = 1'b1;
  endtask

  // More hot rows than four ways in one set, all through pipe 0. Eight ways
  // hold them, so after the first touches every request hits.
  task automatic directed_hot_set();
    row_t rows[$];
    int issued;
    int hits;
    int misses;
    int percent;
    longint start;
    inject_errors = 1'b0;
    hit_ready <= '1;
    miss_ready <= '1;
    set_shape(2, FmtFp32, dim_t'(32));
    rows_in_set(2, 9, HotSetRows, rows);
    issued = 0;
    hits = 0;
    misses = 0;
    start = cycle;
    while (issued < HotSetRequests || pending.size() != 0) begin
      directed_cycle();
      hits += int'(hit_event[0]);
      misses += int'(miss_event[0]);
      if (issued < HotSetRequests && outstanding[0] < HotSetOutstanding &&
          (!req_valid[0] || req_ready[0])) begin
        void'(start_request(0, 2, rows[$urandom_range(0, HotSetRows - 1)]));
        issued++;
      end
      if (cycle - start > CycleLimit) fail("hot set never drained");
    end
    repeat (64) directed_cycle();
    percent = 100 * hits / (hits + misses);
    $display("tb_mrb_cache: hot set of %0d rows in one set, %0d requests, hits %0d, misses %0d, hit rate %0d%%",
             HotSetRows, HotSetRequests, hits, misses, percent);
    if (percent < HotSetMinPercent) begin
      fail($sformatf("hot set hit rate %0d%% is below %0d%%", percent, HotSetMinPercent));
    end
    inject_errors = 1'b1;
  endtask

  // Seven rows of table 1 and one row of table 0 fill two sets, keeping the
  // shapes that the victim test gave the two tables. Table 0 then retires
  // that version, and a new row of table 1 must evict its lines.
  task automatic directed_retired_victim();
    row_t rows[$];
    row_t old_row[$];
    bit hit;
    inject_errors = 1'b0;
    hit_ready <= '1;
    miss_ready <= '1;
    rows_in_set(1, 21, Cfg.cache_ways, rows);
    rows_in_set(0, 21, 1, old_row);
    for (int w = 0; w < Cfg.cache_ways - 1; w++) install(0, 1, rows[w]);
    install(1, 0, old_row[0]);
    current[0] = current[0] + 1;
    set_shape(0, FmtFp32, dim_t'(64));
    repeat (2 * MaxTables) directed_cycle();
    if (watermark[0] != current[0]) fail("directed watermark did not advance");
    install(1, 1, rows[Cfg.cache_ways-1]);
    for (int w = 0; w < Cfg.cache_ways; w++) begin
      directed_request(w % NumPorts, 1, rows[w], hit);
      if (!hit) fail($sformatf("t1 r%0d evicted while a retired line was in its set", rows[w]));
    end
    inject_errors = 1'b1;
  endtask

  // a request of an older, still live version
  task automatic directed_request_at(int p, table_t table_id, row_t row, version_t version,
                                     output bit hit);
    version_t now;
    now = current[table_id];
    current[table_id] = version;
    directed_request(p, table_id, row, hit);
    current[table_id] = now;
  endtask

  function automatic int rounds_of(int lines);
    return (lines + Banks - 1) / Banks;
  endfunction

  // Releases one row and checks the cost and the lines. Every valid line of
  // the row, in any version, must be cleared, every other line must stay,
  // and the cleared count must be what the directed installs put there.
  task automatic directed_release(table_t table_id, row_t row, int table_lines, int installed_lines);
    bit valid_before[Cfg.cache_sets][Cfg.cache_ways];
    line_tag_t tag_before[Cfg.cache_sets][Cfg.cache_ways];
    int bank_taken[Banks];
    int cycles;
    int bound;
    int cleared;
    longint accepted;
    longint start;
    gen[table_id][row]++;
    inval_valid <= 1'b1;
    inval <= '{table_id: table_id, row: row};
    start = cycle;
    do begin
      directed_cycle();
      if (cycle - start > DirectedLimit) fail("directed release never accepted");
    end while (!(inval_valid && inval_ready));
    inval_valid <= 1'b0;
    accepted = cycle;
    for (int set = 0; set < Cfg.cache_sets; set++) begin
      for (int w = 0; w < Cfg.cache_ways; w++) begin
        valid_before[set][w] = u_cache.u_tags.line_valid_q[set][w];
        tag_before[set][w]   = tag_copy[set%Banks][w][set/Banks];
      end
    end
    for (int b = 0; b < Banks; b++) bank_taken[b] = 0;
    while (!inval_done) begin
      directed_cycle();
      for (int b = 0; b < Banks; b++) bank_taken[b] += int'(u_cache.u_tags.inval_grant[b]);
      if (cycle - accepted > DirectedLimit) fail("directed release never done");
    end
    cycles = int'(cycle - accepted + 1);
    bound = InvalFixedCycles + rounds_of(table_lines);
    $display("tb_mrb_cache: release of t%0d r%0d, %0d lines walked, %0d cycles (bound %0d)", table_id,
             row, table_lines, cycles, bound);
    if (cycles > bound) begin
      fail($sformatf("release of t%0d r%0d took %0d cycles, bound %0d", table_id, row, cycles, bound));
    end
    for (int b = 0; b < Banks; b++) begin
      if (bank_taken[b] > rounds_of(table_lines)) begin
        fail($sformatf("release held tag bank %0d for %0d cycles", b, bank_taken[b]));
      end
    end

    cleared = 0;
    for (int set = 0; set < Cfg.cache_sets; set++) begin
      for (int w = 0; w < Cfg.cache_ways; w++) begin
        bit of_row;
        bit expect_valid;
        of_row = tag_before[set][w].table_id == table_id && tag_before[set][w].row == row;
        expect_valid = valid_before[set][w] && !of_row;
        if (u_cache.u_tags.line_valid_q[set][w] != expect_valid) begin
          fail($sformatf("release of t%0d r%0d left set %0d way %0d (t%0d r%0d line %0d) valid %0d",
                         table_id, row, set, w, tag_before[set][w].table_id, tag_before[set][w].row,
                         tag_before[set][w].line, u_cache.u_tags.line_valid_q[set][w]));
        end
        if (valid_before[set][w] && of_row) begin
          cleared++;
          if (set != (int'(SetWidth'(base_set(table_id, row, SetWidth))) ^ int'(tag_before[set][w].line))) begin
            fail($sformatf("line %0d of t%0d r%0d found in set %0d", tag_before[set][w].line, table_id,
                           row, set));
          end
        end
      end
    end
    if (cleared != installed_lines) begin
      fail($sformatf("release of t%0d r%0d cleared %0d lines, %0d were installed", table_id, row, cleared,
                     installed_lines));
    end
  endtask

  // Row releases after a reset, so the line counts of the tables are known.
  // Table 0 has a live FP32 version of 4 lines and a current BF16 version of
  // 2 lines, table 2 has FP32 rows of 9 lines and table 3 BF16 rows of 2.
  // Rows that share the sets of the released row, and the same row number of
  // another table, must still hit afterwards.
  task automatic directed_row_release();
    row_t rows[$];
    row_t wide_rows[$];
    row_t small_rows[$];
    row_t released;
    version_t old_version;
    int base;
    bit hit;
    inject_errors = 1'b0;
    rst_n <= 1'b0;
    req_valid <= '0;
    inval_valid <= 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    hit_ready <= '1;
    miss_ready <= '1;
    repeat (4) directed_cycle();

    set_shape(0, FmtFp32, dim_t'(128));
    set_shape(1, FmtFp32, dim_t'(128));
    old_version = current[0];
    live[0][vindex(0, old_version)]++;
    released = row_t'(5);
    base = int'(SetWidth'(base_set(0, released, SetWidth)));
    rows_in_set(0, base ^ 1, 1, rows);
    rows_in_set(0, base ^ 2, 2, wide_rows);
    rows.push_back(wide_rows[1]);
    install(0, 0, released);
    foreach (rows[i]) install(i % NumPorts, 0, rows[i]);
    install(1, 1, released);
    current[0] = current[0] + 1;
    set_shape(0, FmtBf16, dim_t'(128));
    install(1, 0, released);
    directed_release(0, released, 4, 4 + 2);
    foreach (rows[i]) begin
      directed_request_at(i % NumPorts, 0, rows[i], old_version, hit);
      if (!hit) fail($sformatf("t0 r%0d missed after the release of a row in its sets", rows[i]));
    end
    directed_request(0, 1, released, hit);
    if (!hit) fail("the released row number of another table missed");
    directed_request_at(0, 0, released, old_version, hit);
    if (hit) fail("the released row hit in its older live version");
    directed_request(1, 0, released, hit);
    if (hit) fail("the released row hit in its current version");
    install(1, 0, released);
    live[0][vindex(0, old_version)]--;

    set_shape(2, FmtFp32, dim_t'(288));
    rows_in_set(2, 7, 1, wide_rows);
    rows_in_set(2, 7 ^ 9, 1, rows);
    install(0, 2, wide_rows[0]);
    install(1, 2, rows[0]);
    directed_release(2, wide_rows[0], 9, 9);
    directed_request(1, 2, rows[0], hit);
    if (!hit) fail("a wide row in the sets of the released row missed");
    directed_request(0, 2, wide_rows[0], hit);
    if (hit) fail("the released wide row hit");

    set_shape(3, FmtBf16, dim_t'(128));
    rows_in_set(3, 12, 2, small_rows);
    install(0, 3, small_rows[0]);
    install(1, 3, small_rows[1]);
    directed_release(3, small_rows[0], 2, 2);
    directed_request(0, 3, small_rows[1], hit);
    if (!hit) fail("a row in the set of the released row missed");
    directed_request(1, 3, small_rows[0], hit);
    if (hit) fail("the released row hit");
    inject_errors = 1'b1;
  endtask

  // directed start, then random traffic with one reset in the middle
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    last_progress = 0;
    completed = 0;
    resets_done = 0;
    accepted_misses = 0;
    inject_errors = 1'b1;
    inval_cycles_max = 0;
    inval_cycles_sum = 0;
    inval_count = 0;
    for (int t = 0; t < Tables; t++) begin
      current[t]   = FirstVersion + version_t'(t);
      watermark[t] = current[t];
      for (int v = 0; v < Versions; v++) begin
        desc_fmt[t][v] = random_fmt();
        desc_dim[t][v] = random_dim();
      end
      for (int r = 0; r < SpanRows; r++) gen[t][r] = 0;
    end
    for (int p = 0; p < NumPorts; p++) next_seq[p] = 0;
    model_reset();
    rst_n = 1'b0;
    req_valid = '0;
    req = '0;
    miss_ready = '0;
    fill_valid = '0;
    fill = '0;
    hit_ready = '0;
    inval_valid = 1'b0;
    inval = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    directed_victims();
    directed_direct();
    directed_hot_set();
    directed_retired_victim();
    directed_row_release();

    forever begin
      @(posedge clk);
      cycle++;
      if (resets_done == 0 && completed >= TargetRequests / 2) begin
        rst_n <= 1'b0;
        req_valid <= '0;
        fill_valid <= '0;
        inval_valid <= 1'b0;
        model_reset();
        resets_done++;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        drive_requests(1'b1);
        drive_ready();
        continue;
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (hit_valid[p] && hit_ready[p]) check_beat(p, hit[p], 1'b1);
        if (miss_valid[p] && miss_ready[p]) accept_miss(p, miss[p]);
        if (lookup_valid[p] && lookup_ready[p] && lookup_replay[p]) count_replays++;
        if (merge_event[p]) count_followers++;
        if (hit_event[p]) count_hits++;
        if (miss_event[p]) count_misses++;
        if (fill_done_valid[p] && !fill_done[p].installed) count_dropped++;
      end
      count_merged += int'(u_cache.g_pipe[0].u_pipe.decide_merge) +
          int'(u_cache.g_pipe[1].u_pipe.decide_merge);
      memory_cycle();
      advance_watermarks();
      commit_cycle();
      patch_cycle();
      drive_requests(completed < TargetRequests);
      drive_ready();
      if (completed >= TargetRequests && pending.size() == 0 && patch_state == PatchIdle) break;
      if (cycle - last_progress > HangLimit) begin
        fail($sformatf("no beat for %0d cycles, %0d requests pending", HangLimit, pending.size()));
      end
      if (cycle > CycleLimit) fail("cycle limit");
    end

    $display("tb_mrb_cache: %0d requests, %0d cycles, hits %0d, misses %0d, fills %0d, dropped %0d",
             completed, cycle, count_hits, count_misses, count_fills, count_dropped);
    $display(
        "tb_mrb_cache: resets %0d, followers %0d, cache merges %0d, replays %0d, patches %0d, commits %0d, errors %0d",
        resets_done, count_followers, count_merged, count_replays, count_patches, count_commits,
        count_errors);
    $display("tb_mrb_cache: direct %0d, reserved hits %0d", count_direct, count_reserved_hits);
    $display("tb_mrb_cache: releases under traffic %0d, cycles per release mean %0.2f, max %0d",
             inval_count, real'(inval_cycles_sum) / real'(inval_count > 0 ? inval_count : 1),
             inval_cycles_max);
    if (count_hits == 0 || count_fills == 0 || count_followers == 0 || count_replays == 0 ||
        count_patches == 0 || count_merged == 0 || count_direct == 0 || count_reserved_hits == 0) begin
      fail("a main path was never exercised");
    end
    $display("PASS tb_mrb_cache");
    $finish;
  end

endmodule

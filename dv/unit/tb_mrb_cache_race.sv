module tb_mrb_cache_race;
  import mrb_pkg::*;
  import mrb_cache_pkg::base_set;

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

  localparam int unsigned SetWidth = $clog2(Cfg.cache_sets);
  localparam int unsigned Ways = Cfg.cache_ways;
  localparam int unsigned Banks = Cfg.cache_banks;
  localparam table_t Table = 6'd3;
  localparam version_t Version = 32'h0000_0040;
  // fp32 rows of 32 elements are one line of two beats
  localparam row_fmt_e RowFmt = FmtFp32;
  localparam dim_t RowDim = 10'd32;
  localparam int unsigned WaitLimit = 5000;

  typedef enum int {
    ServedNone,
    ServedHit,
    ServedMiss
  } served_e;

  typedef struct {
    int       pipe;
    row_t     row;
    int       gen;
    row_req_t req;
    int       next_beat;
    served_e  served;
    bit       fill;
  } request_t;

  typedef struct {
    int        id;
    bit        fill;
    fill_idx_t fill_idx;
    row_t      row;
    addr_t     addr;
    int        gen;
    int        beats;
    int        sent;
    int        limit;
  } response_t;

  `include "mrb_cache_dut.svh"

  assign mark_version = {NumPorts{Version}};

  // model state
  request_t pending[int];
  served_e result[int];
  bit result_fill[int];
  response_t responses[NumPorts][$];
  int to_send[NumPorts][$];
  int gen[row_t];
  int filling[row_t];
  row_t fill_row[int];
  int hold_beats[row_t];
  bit [NumPorts-1:0] hit_hold;
  int next_id;
  longint cycle;

  // scenario coverage
  int merge_at_done;
  int merge_early;
  int done_race[NumPorts];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  task automatic fail(string reason);
    $display("FAIL tb_mrb_cache_race: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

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
    for (int w = 0; w < 16; w++) d[w*32+:32] = mix(addr[31:0], 32'(g * 131 + w + 1));
    return d;
  endfunction

  function automatic addr_t row_addr(row_t row);
    return (addr_t'(Table) << 40) | addr_t'(row * LineBytes);
  endfunction

  // rows whose line lands in one set, for collisions
  function automatic void rows_in_set(int set, int count, int skip, ref row_t rows[$]);
    rows.delete();
    for (int r = 1; rows.size() < count; r++) begin
      if (int'(base_set(Table, row_t'(r), SetWidth)) == set) begin
        if (skip > 0) skip--;
        else rows.push_back(row_t'(r));
      end
    end
  endfunction

  // row traffic
  function automatic int issue(int p, row_t row);
    request_t q;
    int id;
    id = next_id++;
    if (!gen.exists(row)) gen[row] = 0;
    q.pipe = p;
    q.row = row;
    q.gen = gen[row];
    q.next_beat = 0;
    q.served = ServedNone;
    q.fill = 1'b0;
    q.req = '0;
    q.req.slot = slot_t'(id);
    q.req.seq = seq_t'(id);
    q.req.table_id = Table;
    q.req.version = Version;
    q.req.row = row;
    q.req.addr = row_addr(row);
    q.req.fmt = RowFmt;
    q.req.dim = RowDim;
    q.req.beats = row_data_beats(RowFmt, RowDim);
    q.req.weight = $urandom();
    q.req.epoch = 1'(id);
    pending[id] = q;
    to_send[p].push_back(id);
    return id;
  endfunction

  function automatic int find_request(int p, seq_t seq);
    foreach (pending[id]) begin
      if (pending[id].pipe == p && pending[id].req.seq == seq) return id;
    end
    return -1;
  endfunction

  function automatic void finish(int id);
    result[id] = pending[id].served;
    result_fill[id] = pending[id].fill;
    pending.delete(id);
  endfunction

  task automatic check_hit(int p, pipe_beat_t beat);
    int id;
    request_t q;
    id = find_request(p, beat.seq);
    if (id < 0) fail($sformatf("pipe %0d hit beat for unknown seq %0d", p, beat.seq));
    q = pending[id];
    if (q.served == ServedMiss) fail($sformatf("request %0d served by a miss and a hit", id));
    q.served = ServedHit;
    if (int'(beat.beat) != q.next_beat || beat.slot != q.req.slot || !beat.cached ||
        beat.error || beat.weight != q.req.weight || beat.epoch != q.req.epoch ||
        beat.last != (q.next_beat == int'(q.req.beats) - 1)) begin
      fail($sformatf("request %0d row %0d beat %0d fields", id, q.row, beat.beat));
    end
    if (beat.data != beat_content(q.req.addr + addr_t'(64 * q.next_beat), q.gen)) begin
      fail($sformatf(
           "request %0d row %0d beat %0d data is not generation %0d", id, q.row, beat.beat, q.gen));
    end
    q.next_beat++;
    pending[id] = q;
    if (beat.last) finish(id);
  endtask

  task automatic accept_miss(int p, mem_req_t m);
    int id;
    request_t q;
    response_t r;
    id = find_request(p, m.seq);
    if (id < 0) fail($sformatf("pipe %0d miss for unknown seq %0d", p, m.seq));
    q = pending[id];
    if (q.served != ServedNone) fail($sformatf("request %0d served twice", id));
    if (m.addr != q.req.addr || m.beats != q.req.beats || !m.deliver || m.slot != q.req.slot)
      fail($sformatf("request %0d miss fields", id));
    q.served = ServedMiss;
    q.fill = m.fill;
    pending[id] = q;
    r.id = id;
    r.fill = m.fill;
    r.fill_idx = m.fill_idx;
    r.row = q.row;
    r.addr = m.addr;
    r.gen = gen[q.row];
    r.beats = int'(m.beats);
    r.sent = 0;
    r.limit = m.fill && hold_beats.exists(q.row) ? hold_beats[q.row] : -1;
    responses[p].push_back(r);
  endtask

  // one beat per port per cycle, from the oldest response not held
  task automatic memory_cycle();
    for (int p = 0; p < NumPorts; p++) begin
      fill_valid[p] <= 1'b0;
      for (int i = 0; i < responses[p].size(); i++) begin
        response_t r;
        r = responses[p][i];
        if (r.limit >= 0 && hold_beats.exists(r.row)) r.limit = hold_beats[r.row];
        else r.limit = -1;
        if (r.limit < 0 || r.sent < r.limit) begin
          if (r.fill) begin
            fill_valid[p] <= 1'b1;
            fill[p] <= '{
                fill_idx: r.fill_idx,
                beat: beat_idx_t'(r.sent),
                last: r.sent == r.beats - 1,
                error: 1'b0,
                data: beat_content(r.addr + addr_t'(64 * r.sent), r.gen)
            };
          end
          r.sent++;
          if (r.sent == r.beats) begin
            responses[p].delete(i);
            finish(r.id);
          end else begin
            responses[p][i] = r;
          end
          break;
        end
      end
    end
  endtask

  initial
    forever begin
      @(posedge clk);
      cycle++;
      if (rst_n) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (hit_valid[p] && hit_ready[p]) check_hit(p, hit[p]);
          if (miss_valid[p] && miss_ready[p]) accept_miss(p, miss[p]);
          if (alloc_valid[p]) begin
            fill_row[int'(alloc[p].fill_idx)] = alloc[p].row;
            filling[alloc[p].row] = 1;
          end
          if (fill_done_valid[p]) begin
            filling[fill_row[int'(fill_done[p].fill_idx)]] = 0;
            for (int q = 0; q < NumPorts; q++) begin
              if (u_dedup.in_valid_q[q] && u_dedup.in_q[q].row == fill_row[int'(fill_done[p].fill_idx)])
                done_race[q]++;
            end
          end
        end
        if (u_cache.g_pipe[1].u_pipe.decide_merge) begin
          if (u_cache.u_mshr.complete_any &&
            u_cache.u_mshr.complete_idx == u_cache.g_pipe[1].u_pipe.record_hit_idx) begin
            merge_at_done++;
          end else begin
            merge_early++;
          end
        end
        memory_cycle();
        for (int p = 0; p < NumPorts; p++) begin
          if (req_valid[p] && req_ready[p]) req_valid[p] <= 1'b0;
          if ((!req_valid[p] || req_ready[p]) && to_send[p].size() != 0) begin
            req_valid[p] <= 1'b1;
            req[p] <= pending[to_send[p].pop_front()].req;
          end
          hit_ready[p] <= !hit_hold[p];
        end
      end
    end

  task automatic restart();
    rst_n <= 1'b0;
    req_valid <= '0;
    fill_valid <= '0;
    inval_valid <= 1'b0;
    hit_ready <= '0;
    repeat (3) @(posedge clk);
    pending.delete();
    filling.delete();
    fill_row.delete();
    hold_beats.delete();
    for (int p = 0; p < NumPorts; p++) begin
      responses[p].delete();
      to_send[p].delete();
      hit_hold[p] = 1'b0;
    end
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (pending.size() != 0 || to_send[0].size() != 0 || to_send[1].size() != 0) begin
      @(posedge clk);
      if (++waited > WaitLimit) fail($sformatf("%0d requests never served", pending.size()));
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic wait_served(int id);
    int waited;
    waited = 0;
    while (!result.exists(
        id
    )) begin
      @(posedge clk);
      if (++waited > WaitLimit) fail($sformatf("request %0d never served", id));
    end
  endtask

  task automatic expect_result(int id, served_e served, bit alloc_fill, string what);
    if (!result.exists(
            id
        ) || result[id] != served || (served == ServedMiss && result_fill[id] != alloc_fill))
      fail(what);
  endtask

  // first touch fills the miss filter, the second allocates
  task automatic touch(int p, row_t row);
    int id;
    id = issue(p, row);
    wait_served(id);
  endtask

  task automatic install(int p, row_t row);
    int id;
    touch(p, row);
    id = issue(p, row);
    wait_served(id);
    while (filling.exists(row) && filling[row] != 0) @(posedge clk);
    expect_result(id, ServedMiss, 1'b1, $sformatf("row %0d was not allocated", row));
  endtask

  task automatic invalidate(row_t row);
    int waited;
    gen[row]++;
    inval_valid <= 1'b1;
    inval <= '{table_id: Table, row: row};
    do @(posedge clk); while (!inval_ready);
    inval_valid <= 1'b0;
    waited = 0;
    while (!inval_done) begin
      @(posedge clk);
      if (++waited > WaitLimit) fail("invalidation never done");
    end
  endtask

  // Hits held at both pipe inputs while a candidate miss finds every way of
  // its set pinned. The miss must be fetched without allocation. Pins last
  // from the line hit to the grant of the last beat read, and victim choice
  // reads the pins of both pipes.
  task automatic hit_pinned_every_way(int p);
    row_t rows  [$];
    row_t filler[$];
    int   late;
    int   held  [$];
    restart();
    rows_in_set(5, Ways + 1, 0, rows);
    rows_in_set(9, 1, 0, filler);
    for (int w = 0; w < Ways; w++) install(p, rows[w]);
    install(p, filler[0]);
    touch(1 - p, rows[Ways]);

    hit_hold = '1;
    for (int q = 0; q < NumPorts; q++) begin
      repeat (2) void'(issue(q, filler[0]));
      for (int w = 0; w < Ways / NumPorts; w++) held.push_back(issue(q, rows[q*Ways/NumPorts+w]));
    end
    repeat (30) @(posedge clk);
    late = issue(p, rows[Ways]);
    wait_served(late);
    while (filling.exists(rows[Ways]) && filling[rows[Ways]] != 0) @(posedge clk);
    repeat (40) @(posedge clk);
    foreach (held[i]) if (result.exists(held[i])) fail("pinned hit read before the miss ended");
    hit_hold = '0;
    wait_idle();
    foreach (held[i]) expect_result(held[i], ServedHit, 1'b0, "pinned row did not hit");
    expect_result(late, ServedMiss, 1'b0, "miss allocated a pinned way");
  endtask

  // Hit held on one pipe on a line that the other pipe installed, while that
  // pipe allocates into the set enough times to pass every way. Tags are
  // banked by set, so the two pipes never decide on one set in one cycle.
  task automatic hit_pinned_other_pipe(int p);
    row_t rows  [$];
    row_t filler[$];
    row_t movers[$];
    int   held;
    restart();
    rows_in_set(6, Ways / NumPorts, 0, rows);
    rows_in_set(6, 2 * Ways, Ways / NumPorts, movers);
    rows_in_set(10, 1, 0, filler);
    foreach (rows[w]) install(p, rows[w]);
    install(1 - p, filler[0]);

    hit_hold[1-p] = 1'b1;
    repeat (2) void'(issue(1 - p, filler[0]));
    held = issue(1 - p, rows[0]);
    repeat (30) @(posedge clk);
    foreach (movers[m]) install(p, movers[m]);
    if (result.exists(held)) fail("pinned hit read before the allocations ended");
    hit_hold[1-p] = 1'b0;
    wait_idle();
    expect_result(held, ServedHit, 1'b0, "pinned row did not hit");
  endtask

  // Candidates for one set sent back to back so that each lookup follows the
  // previous one by a cycle, into a set with every way still invalid. The
  // MSHR and way are reserved in the cycle they are chosen, so the next
  // lookup already finds them busy.
  task automatic misses_back_to_back(int p, int count);
    row_t rows[$];
    int   ids [$];
    restart();
    rows_in_set(7, count, 0, rows);
    foreach (rows[i]) touch(p, rows[i]);
    foreach (rows[i]) hold_beats[rows[i]] = 0;
    foreach (rows[i]) ids.push_back(issue(p, rows[i]));
    repeat (40) @(posedge clk);
    hold_beats.delete();
    wait_idle();
    foreach (ids[i])
      expect_result(ids[i], ServedMiss, 1'b1, "back to back candidate not allocated");
    ids.delete();
    foreach (rows[i]) ids.push_back(issue(p, rows[i]));
    wait_idle();
    foreach (ids[i]) expect_result(ids[i], ServedHit, 1'b0, "back to back fill not installed");
  endtask

  // Misses on both pipes into one set in the same cycle.
  task automatic misses_both_pipes();
    row_t rows[$];
    int   ids [$];
    restart();
    rows_in_set(8, Cfg.miss_filter, 0, rows);
    foreach (rows[i]) touch(i % NumPorts, rows[i]);
    foreach (rows[i]) hold_beats[rows[i]] = 1;
    foreach (rows[i]) ids.push_back(issue(i % NumPorts, rows[i]));
    repeat (40) @(posedge clk);
    hold_beats.delete();
    wait_idle();
    foreach (ids[i]) expect_result(ids[i], ServedMiss, 1'b1, "paired candidate not allocated");
    ids.delete();
    foreach (rows[i]) ids.push_back(issue((i + 1) % NumPorts, rows[i]));
    wait_idle();
    foreach (ids[i]) expect_result(ids[i], ServedHit, 1'b0, "paired fill not installed");
  endtask

  // The only way of the set that is not pinned holds the old row. A new row
  // evicts it, its fill is held after one beat, and the old row is looked up
  // and released at an offset from the last fill beat. Another candidate
  // then looks for a way while the fill is still open. The tag changes only
  // when the fill drains, and the MSHR keeps the way busy until then, so a
  // cleared valid bit never frees a way that is being filled.
  task automatic release_racing_eviction(int offset);
    row_t rows[$];
    row_t filler[$];
    row_t old_row;
    row_t new_row;
    row_t late_row;
    int probe;
    int ids[$];
    restart();
    rows_in_set(11, Ways + 2, 0, rows);
    rows_in_set(12, 1, 0, filler);
    old_row  = rows[0];
    new_row  = rows[Ways];
    late_row = rows[Ways+1];
    for (int w = 0; w < Ways; w++) install(0, rows[w]);
    install(1, filler[0]);

    // ways 1 to 6 pinned on pipe 1 and way 7 on pipe 0
    hit_hold = '1;
    for (int q = 0; q < NumPorts; q++) repeat (2) void'(issue(q, filler[0]));
    for (int w = 1; w < Ways - 1; w++) ids.push_back(issue(1, rows[w]));
    ids.push_back(issue(0, rows[Ways-1]));
    touch(0, new_row);
    touch(0, late_row);

    hold_beats[new_row] = 1;
    ids.push_back(issue(0, new_row));
    while (!filling.exists(new_row) || filling[new_row] == 0) @(posedge clk);
    repeat (20) @(posedge clk);
    probe = issue(0, old_row);
    wait_served(probe);
    expect_result(probe, ServedMiss, 1'b0, "hit on a way being refilled");

    if (offset < 0) begin
      invalidate(old_row);
      ids.push_back(issue(0, late_row));
      repeat (-offset) @(posedge clk);
      hold_beats.delete();
    end else begin
      hold_beats.delete();
      repeat (offset) @(posedge clk);
      invalidate(old_row);
      ids.push_back(issue(0, late_row));
    end
    wait_served(ids[$]);
    repeat (20) @(posedge clk);
    hit_hold = '0;
    wait_idle();

    // read back on both pipes
    foreach (rows[i]) ids.push_back(issue(i % NumPorts, rows[rows.size()-1-i]));
    wait_idle();
  endtask

  // Rows of two sets in one bank allocate on the two pipes with both fills
  // held, then the fills return beat for beat in the same cycles. A data RAM
  // takes one write a cycle, so the two lines must sit in different way
  // groups, and both read back whole from either pipe.
  task automatic fills_meet_on_one_ram(int spread);
    row_t rows[$];
    row_t other[$];
    int ids[$];
    restart();
    rows_in_set(16, spread, 0, rows);
    rows_in_set(16 + Banks, spread, 0, other);
    foreach (rows[i]) begin
      touch(0, rows[i]);
      touch(1, other[i]);
    end
    foreach (rows[i]) begin
      hold_beats[rows[i]]  = 0;
      hold_beats[other[i]] = 0;
    end
    foreach (rows[i]) begin
      ids.push_back(issue(0, rows[i]));
      ids.push_back(issue(1, other[i]));
    end
    repeat (40) @(posedge clk);
    hold_beats.delete();
    wait_idle();
    foreach (ids[i]) expect_result(ids[i], ServedMiss, 1'b1, "paired candidate not allocated");
    ids.delete();
    foreach (rows[i]) begin
      ids.push_back(issue(1, rows[i]));
      ids.push_back(issue(0, other[i]));
    end
    wait_idle();
    foreach (ids[i]) expect_result(ids[i], ServedHit, 1'b0, "paired fill not installed");
  endtask

  // A request held at the lookup input of pipe 1 after passing dedup, then
  // let in at an offset from the last beat of the fill that pipe 0 starts
  // for the same row. A merge is stored in the cycle it is decided and polls
  // its record from the next cycle, so a record freed in that cycle is seen.
  task automatic merge_near_fill_end(int offset);
    row_t rows[$];
    row_t filler[$];
    int held;
    int waited;
    restart();
    rows_in_set(13, 1, 0, rows);
    rows_in_set(14, 1, 0, filler);
    install(0, filler[0]);
    touch(0, rows[0]);

    hit_hold[1] = 1'b1;
    waited = 0;
    while (lookup_ready[1] || lookup_valid[1] || to_send[1].size() != 0) begin
      if (!lookup_valid[1] && to_send[1].size() == 0) void'(issue(1, filler[0]));
      repeat (6) @(posedge clk);
      if (++waited > 100) fail("pipe 1 input never filled");
    end
    held = issue(1, rows[0]);
    repeat (6) @(posedge clk);
    if (!(lookup_valid[1] && !lookup_ready[1] && lookup[1].row == rows[0]))
      fail("request not held at the lookup input");

    hold_beats[rows[0]] = 1;
    void'(issue(0, rows[0]));
    while (!filling.exists(rows[0]) || filling[rows[0]] == 0) @(posedge clk);
    repeat (10) @(posedge clk);
    if (offset < 0) begin
      hit_hold[1] = 1'b0;
      repeat (-offset) @(posedge clk);
      hold_beats.delete();
    end else begin
      hold_beats.delete();
      repeat (offset) @(posedge clk);
      hit_hold[1] = 1'b0;
    end
    wait_idle();
    if (!result.exists(held)) fail("held request lost");
  endtask

  // A stream of requests for a filling row on both pipes across the cycle of
  // its fill_done, so that one meets the dedup entry as it ends. Such a
  // request does not match and goes on to lookup, where the line now hits.
  task automatic dedup_at_fill_done(int lead);
    row_t rows  [$];
    int   first;
    restart();
    rows_in_set(15, 1, 0, rows);
    touch(0, rows[0]);
    hold_beats[rows[0]] = 1;
    first = issue(0, rows[0]);
    while (!filling.exists(rows[0]) || filling[rows[0]] == 0) @(posedge clk);
    repeat (lead) begin
      for (int p = 0; p < NumPorts; p++) void'(issue(p, rows[0]));
    end
    repeat (lead / 2) @(posedge clk);
    hold_beats.delete();
    wait_idle();
  endtask

  initial begin
    int seed;
    int only;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // +case=N runs one group of scenarios
    if (!$value$plusargs("case=%d", only)) only = 0;
    void'($urandom(seed));
    cycle = 0;
    next_id = 0;
    merge_at_done = 0;
    merge_early = 0;
    done_race = '{0, 0};
    rst_n = 1'b0;
    req_valid = '0;
    req = '0;
    miss_ready = '1;
    fill_valid = '0;
    fill = '0;
    hit_ready = '0;
    inval_valid = 1'b0;
    inval = '0;

    // hit evicted before it is read
    if (only == 0 || only == 1) begin
      for (int p = 0; p < NumPorts; p++) hit_pinned_every_way(p);
      for (int p = 0; p < NumPorts; p++) hit_pinned_other_pipe(p);
    end

    // misses in consecutive cycles
    if (only == 0 || only == 2) begin
      for (int p = 0; p < NumPorts; p++) misses_back_to_back(p, Cfg.miss_filter);
      misses_both_pipes();
    end

    // fills of both ports into one data RAM
    if (only == 0 || only == 6) begin
      for (int spread = 1; spread <= 2; spread++) fills_meet_on_one_ram(spread);
    end

    // release racing an eviction and a fill
    if (only == 0 || only == 3) begin
      release_racing_eviction(-40);
      for (int offset = -8; offset <= 12; offset++) release_racing_eviction(offset);
    end

    // merge after the fill ended
    if (only == 0 || only == 4) begin
      for (int offset = -24; offset <= 8; offset++) merge_near_fill_end(offset);
      if (merge_at_done == 0 || merge_early == 0) begin
        fail($sformatf(
             "merge timing not reached (%0d at fill end, %0d before)", merge_at_done, merge_early));
      end
    end

    // dedup match in the cycle of fill_done
    if (only == 0 || only == 5) begin
      for (int lead = 2; lead <= 12; lead++) dedup_at_fill_done(lead);
      if (done_race[0] == 0 || done_race[1] == 0) fail("dedup match at fill_done not reached");
    end

    $display("tb_mrb_cache_race: %0d requests, %0d cycles, merges at fill end %0d, before %0d",
             next_id, cycle, merge_at_done, merge_early);
    $display("PASS tb_mrb_cache_race");
    $finish;
  end

endmodule

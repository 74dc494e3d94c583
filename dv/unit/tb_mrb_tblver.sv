module tb_mrb_tblver;
  import mrb_pkg::*;

  localparam mrb_cfg_t Cfg = MrbDefaultCfg;
  localparam int NumTables = Cfg.num_tables;
  localparam int NumEntries = Cfg.count_entries;
  localparam int MaxInflight = NumPorts * Cfg.slots_per_pipe;
  // A watermark follows its oldest live version within BaseLag cycles, plus
  // one cycle for every version that died in the last DeathWindow cycles,
  // because the unit unlinks dead versions one per cycle.
  localparam int BaseLag = 4;
  localparam int DeathWindow = 64;
  localparam int HistoryDepth = 256;
  localparam int AckLimit = 64;
  localparam int CycleLimit = 300000;

  logic clk;
  logic rst_n = 1'b0;

  logic stage_valid;
  table_t stage_table;
  tbl_desc_t stage_desc;
  logic commit_valid;
  table_t commit_table;
  logic commit_ready;
  logic commit_ack;
  table_t commit_ack_table;
  version_t commit_version;
  table_t info_table;
  version_t info_version;
  version_t info_retired;
  tbl_desc_t info_desc;
  logic retire_event;
  table_t snap_table;
  tbl_snapshot_t snap;
  logic snap_usable;
  logic snap_take;
  logic [NumPorts-1:0] count_release_valid;
  count_idx_t [NumPorts-1:0] count_release_idx;
  table_t [NumPorts-1:0] mark_table;
  version_t [NumPorts-1:0] mark_version;

  mrb_tblver #(
      .Cfg(Cfg)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .stage_valid        (stage_valid),
      .stage_table        (stage_table),
      .stage_desc         (stage_desc),
      .commit_valid       (commit_valid),
      .commit_table       (commit_table),
      .commit_ready       (commit_ready),
      .commit_ack         (commit_ack),
      .commit_ack_table   (commit_ack_table),
      .commit_version     (commit_version),
      .info_table         (info_table),
      .info_version       (info_version),
      .info_retired       (info_retired),
      .info_desc          (info_desc),
      .retire_event       (retire_event),
      .snap_table         (snap_table),
      .snap               (snap),
      .snap_usable        (snap_usable),
      .snap_take          (snap_take),
      .count_release_valid(count_release_valid),
      .count_release_idx  (count_release_idx),
      .mark_table         (mark_table),
      .mark_version       (mark_version)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // corner coverage, read from inside the unit
  int seen_reuse = 0;
  int seen_pair = 0;
  int seen_retag_head = 0;
  int seen_full = 0;
  int unlinked_at[int];
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.commit_alloc && unlinked_at.exists(
              int'(dut.alloc_idx_q)
          ) && cycle - unlinked_at[int'(dut.alloc_idx_q)] < 4) begin
        seen_reuse++;
      end
      if (dut.unlink_valid_q) unlinked_at[int'(dut.unlink_idx_q)] = cycle;
      if (dut.unlink_valid_q && dut.dead_q[dut.unlink_right]) seen_pair++;
      if (dut.watermark_to_new) seen_retag_head++;
      if (dut.free_q == '0) seen_full++;
    end
  end

  // reference model
  typedef struct {
    count_idx_t idx;
    int         table_id;
    version_t   version;
  } bag_t;

  bag_t bags[$];
  version_t current[NumTables];
  tbl_desc_t active[NumTables];
  tbl_desc_t shadow[NumTables];
  version_t superseded[NumTables][$];
  int bag_count[longint];
  int key_entry[longint];
  longint entry_key[int];
  version_t history[NumTables][HistoryDepth];
  int history_pos;
  int deaths[DeathWindow];
  int recent_deaths;
  int dead_this_cycle;

  // The snapshot and the descriptor read leave the unit from registers. The snapshot shows the
  // table of the cycle before, after that cycle's commit, and a take of that cycle gets its entry
  // from it. The descriptor read shows the table of the cycle before, as it stood in that cycle.
  version_t expect_snap_version;
  tbl_desc_t expect_snap_desc;
  tbl_desc_t expect_info_desc;
  int take_landing;
  int seen_usable = 0;
  int seen_unusable = 0;

  // stimulus state
  int seed;
  int cycle;
  int commit_wait;
  logic expect_ack;
  logic commit_fired;
  table_t expect_ack_table;
  version_t expect_ack_version;
  table_t focus_table;
  version_t focus_last;
  logic focus_seen;
  int table_span;
  int p_stage;
  int p_commit;
  int p_take;
  int p_release;
  logic hold_commit;
  table_t hold_table;
  int take_bias_table;

  function automatic longint key_of(table_t table_id, version_t version);
    return (longint'(table_id) << 32) | longint'(version);
  endfunction

  function automatic version_t true_watermark(int table_id);
    return superseded[table_id].size() != 0 ? superseded[table_id][0] : current[table_id];
  endfunction

  function automatic logic not_older(version_t reference, version_t value);
    return 32'(value - reference) < 32'h8000_0000;
  endfunction

  task automatic fail(string reason);
    $display("FAIL tb_mrb_tblver: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  task automatic model_reset();
    bags.delete();
    bag_count.delete();
    key_entry.delete();
    entry_key.delete();
    for (int t = 0; t < NumTables; t++) begin
      current[t] = '0;
      active[t]  = '0;
      shadow[t]  = '0;
      superseded[t].delete();
      for (int h = 0; h < HistoryDepth; h++) history[t][h] = '0;
    end
    expect_ack = 1'b0;
    commit_fired = 1'b0;
    commit_wait = 0;
    focus_seen = 1'b0;
    history_pos = 0;
    deaths = '{default: 0};
    recent_deaths = 0;
    dead_this_cycle = 0;
    expect_snap_version = '0;
    expect_snap_desc = '0;
    expect_info_desc = '0;
    take_landing = -1;
  endtask

  // the entry of the last cycle's take, from the registered snapshot
  task automatic land_take();
    longint key;
    if (take_landing < 0) return;
    key = key_of(table_t'(bags[take_landing].table_id), bags[take_landing].version);
    check_entry(key, snap.count_idx);
    bags[take_landing].idx = snap.count_idx;
    take_landing = -1;
  endtask

  task automatic drive_idle();
    stage_valid = 1'b0;
    stage_table = '0;
    stage_desc = '0;
    commit_valid = 1'b0;
    commit_table = '0;
    snap_table = '0;
    snap_take = 1'b0;
    count_release_valid = '0;
    count_release_idx = '0;
    info_table = '0;
    mark_table = '0;
  endtask

  // Half of the descriptors are drawn near the limits of the descriptor check, so both
  // outcomes reach the snapshot.
  function automatic tbl_desc_t random_desc();
    logic [127:0] bits;
    tbl_desc_t desc;
    int bytes;
    bits = {$urandom(), $urandom(), $urandom(), $urandom()};
    desc = tbl_desc_t'(bits[$bits(tbl_desc_t)-1:0]);
    if ($urandom_range(1) == 0) begin
      desc.fmt = row_fmt_e'($urandom_range(5));
      desc.dim = $urandom_range(3) == 0 ? dim_t'($urandom_range(520)) :
          dim_t'(8 * $urandom_range(1, 64));
      bytes = int'(desc.dim) * (desc.fmt == FmtFp32 ? 4 : desc.fmt == FmtInt8 ? 1 : 2);
      if (desc.fmt == FmtInt4) bytes = int'(desc.dim) / 2;
      bytes = ((bytes + 63) / 64 + int'($urandom_range(2)) - 1) * 64;
      desc.stride = $urandom_range(7) == 0 ? stride_t'($urandom()) : stride_t'(bytes);
    end
    return desc;
  endfunction

  // the descriptor check of the specification, on the snapshot descriptor
  function automatic bit desc_ok(tbl_desc_t desc);
    int bytes;
    case (desc.fmt)
      FmtFp32: bytes = int'(desc.dim) * 4;
      FmtBf16, FmtFp16: bytes = int'(desc.dim) * 2;
      FmtInt8: bytes = int'(desc.dim) + 4;
      default: bytes = int'(desc.dim) / 2 + 4;
    endcase
    return desc.dim >= 8 && desc.dim <= 512 && desc.dim % 8 == 0 && desc.fmt <= FmtInt4 &&
        desc.stride % 64 == 0 && int'(desc.stride) >= bytes;
  endfunction

  function automatic table_t pick_table();
    if (take_bias_table >= 0 && $urandom_range(3) == 0) return table_t'(take_bias_table);
    return table_t'($urandom_range(table_span - 1));
  endfunction

  // the entry of a live key stays fixed, and no two live keys share one
  task automatic check_entry(longint key, count_idx_t idx);
    if (32'(idx) >= NumEntries) fail("count entry out of range");
    if (key_entry.exists(key)) begin
      if (key_entry[key] != int'(idx)) fail("count entry of a live version moved");
    end else begin
      if (entry_key.exists(int'(idx))) fail("count entry shared by two live versions");
      key_entry[key] = int'(idx);
      entry_key[int'(idx)] = key;
    end
  endtask

  task automatic drop_key(longint key);
    if (key_entry.exists(key)) begin
      entry_key.delete(key_entry[key]);
      key_entry.delete(key);
    end
    bag_count.delete(key);
  endtask

  task automatic release_bag(int position);
    bag_t   bag;
    longint key;
    bag = bags[position];
    bags.delete(position);
    key = key_of(table_t'(bag.table_id), bag.version);
    bag_count[key] = bag_count[key] - 1;
    if (bag_count[key] == 0 && bag.version != current[bag.table_id]) begin
      int found;
      found = -1;
      foreach (superseded[bag.table_id][i]) begin
        if (superseded[bag.table_id][i] == bag.version) found = i;
      end
      if (found < 0) fail("model lost a superseded version");
      superseded[bag.table_id].delete(found);
      drop_key(key);
      dead_this_cycle++;
    end
  endtask

  // outputs against the model, before this cycle's events
  task automatic check_outputs();
    version_t low;
    version_t high;
    table_t   tables[3];
    version_t seen  [3];
    int       lag;

    if (commit_ack !== expect_ack) fail("commit_ack pulse missing or extra");
    if (expect_ack) begin
      if (commit_ack_table != expect_ack_table || commit_version != expect_ack_version) begin
        fail("commit_ack carries the wrong table or version");
      end
    end

    if (snap.version != expect_snap_version) fail("snapshot version");
    if (snap.desc != expect_snap_desc) fail("snapshot descriptor");
    if (snap_usable !== desc_ok(expect_snap_desc)) fail("snapshot descriptor check");
    if (desc_ok(expect_snap_desc)) seen_usable++;
    else seen_unusable++;
    if (info_version != current[info_table]) fail("info version");
    if (info_desc != expect_info_desc) fail("info descriptor");
    expect_info_desc = active[info_table];

    tables[0] = info_table;
    seen[0] = info_retired;
    for (int p = 0; p < NumPorts; p++) begin
      tables[p+1] = mark_table[p];
      seen[p+1]   = mark_version[p];
    end
    lag = BaseLag + recent_deaths;
    if (lag >= HistoryDepth) fail("watermark stalled behind unlinks");
    for (int i = 0; i < 3; i++) begin
      high = history[tables[i]][history_pos];
      low  = history[tables[i]][(history_pos+HistoryDepth-lag)%HistoryDepth];
      if (!not_older(seen[i], high)) fail("watermark ahead of the oldest live version");
      if (!not_older(low, seen[i])) fail("watermark lags too far");
    end

    if (focus_seen && mark_table[0] == focus_table && mark_version[0] != focus_last) begin
      if (!retire_event) fail("watermark advanced without retire_event");
    end
    focus_seen  = 1'b1;
    focus_table = mark_table[0];
    focus_last  = mark_version[0];
  endtask

  // this cycle's transfers, in the order the unit applies them
  task automatic apply_events(int first = -1, int second = -1);
    if (stage_valid) shadow[stage_table] = stage_desc;

    if (first >= 0 && second > first) begin
      release_bag(second);
      release_bag(first);
    end else begin
      if (first >= 0) release_bag(first);
      if (second >= 0) release_bag(second);
    end

    expect_ack   = 1'b0;
    commit_fired = commit_valid && commit_ready;
    if (commit_fired) begin
      longint old_key;
      old_key = key_of(commit_table, current[commit_table]);
      if (bag_count.exists(old_key) && bag_count[old_key] > 0) begin
        superseded[commit_table].push_back(current[commit_table]);
      end else begin
        drop_key(old_key);
      end
      current[commit_table] = current[commit_table] + 1;
      active[commit_table] = shadow[commit_table];
      expect_ack = 1'b1;
      expect_ack_table = commit_table;
      expect_ack_version = current[commit_table];
    end

    // a take in the cycle of its table's commit counts on the new version
    if (snap_take) begin
      longint key;
      bag_t   bag;
      key = key_of(snap_table, current[snap_table]);
      bag.idx = '0;
      bag.table_id = int'(snap_table);
      bag.version = current[snap_table];
      bag_count[key] = bag_count.exists(key) ? bag_count[key] + 1 : 1;
      bags.push_back(bag);
      take_landing = bags.size() - 1;
    end
    expect_snap_version = current[snap_table];
    expect_snap_desc = active[snap_table];

    history_pos = (history_pos + 1) % HistoryDepth;
    for (int t = 0; t < NumTables; t++) history[t][history_pos] = true_watermark(t);

    recent_deaths += dead_this_cycle - deaths[cycle%DeathWindow];
    deaths[cycle%DeathWindow] = dead_this_cycle;
    dead_this_cycle = 0;
  endtask

  // random stimulus for one cycle; releases are chosen and removed here
  task automatic drive_cycle();
    int chosen[NumPorts];

    land_take();

    stage_valid = $urandom_range(99) < p_stage;
    stage_table = pick_table();
    stage_desc  = random_desc();

    if (commit_valid && !commit_fired) begin
      commit_wait++;
    end else begin
      commit_wait  = 0;
      commit_valid = hold_commit || $urandom_range(99) < p_commit;
      commit_table = hold_commit ? hold_table : pick_table();
    end
    if (commit_wait > AckLimit) fail("commit not accepted within the bound");

    snap_table = pick_table();
    snap_take = bags.size() < MaxInflight && $urandom_range(99) < p_take;

    count_release_valid = '0;
    count_release_idx = '0;
    for (int p = 0; p < NumPorts; p++) begin
      chosen[p] = -1;
      if (bags.size() > p && $urandom_range(99) < p_release) begin
        chosen[p] = $urandom_range(bags.size() - 1);
        if (p == 1 && chosen[0] == chosen[1]) chosen[1] = -1;
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (chosen[p] >= 0) begin
        count_release_valid[p] = 1'b1;
        count_release_idx[p]   = bags[chosen[p]].idx;
      end
    end
    // keep slots free for a take when the pool of bags is full
    if (snap_take && bags.size() + 1 > MaxInflight) snap_take = 1'b0;

    info_table = table_t'($urandom_range(NumTables - 1));
    if ($urandom_range(15) == 0 || cycle % 40 == 0) mark_table[0] = pick_table();
    mark_table[1] = pick_table();
    if ($urandom_range(1) == 1) info_table = pick_table();

    #1;
    check_outputs();
    apply_events(chosen[0], chosen[1]);
  endtask

  task automatic run_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      cycle++;
      if (cycle > CycleLimit) fail("watchdog");
      drive_cycle();
    end
  endtask

  // finish the pending commit, then stop commits
  task automatic settle(int count);
    int saved_commit;
    saved_commit = p_commit;
    p_commit = 0;
    hold_commit = 1'b0;
    run_cycles(count);
    p_commit = saved_commit;
  endtask

  task automatic do_reset(int length);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    model_reset();
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    cycle++;
    drive_cycle();
  endtask

  // let a commit already offered complete before a directed sequence
  task automatic finish_commit();
    table_t held;
    while (commit_valid && !commit_fired) begin
      held = commit_table;
      @(negedge clk);
      cycle++;
      drive_idle_randoms();
      commit_valid = 1'b1;
      commit_table = held;
      #1;
      check_outputs();
      apply_events();
    end
  endtask

  // one bag on each of many superseded versions of a table
  task automatic stack_versions(table_t table_id, int depth);
    int saved[4];
    saved = '{p_stage, p_commit, p_take, p_release};
    p_release = 0;
    p_commit = 0;
    p_take = 0;
    take_bias_table = -1;
    finish_commit();
    for (int i = 0; i < depth; i++) begin
      @(negedge clk);
      cycle++;
      drive_idle_randoms();
      snap_take = bags.size() < MaxInflight;
      snap_table = table_id;
      commit_valid = 1'b1;
      commit_table = table_id;
      while (1) begin
        #1;
        check_outputs();
        apply_events();
        if (commit_valid && commit_ready) break;
        @(negedge clk);
        cycle++;
        drive_idle_randoms();
        commit_valid = 1'b1;
        commit_table = table_id;
      end
    end
    @(negedge clk);
    cycle++;
    drive_idle_randoms();
    #1;
    check_outputs();
    apply_events();
    p_stage = saved[0];
    p_commit = saved[1];
    p_take = saved[2];
    p_release = saved[3];
  endtask

  // release neighbouring versions of a stack in one cycle, in either port order
  task automatic release_neighbours();
    int first;
    int second;
    while (bags.size() != 0) begin
      @(negedge clk);
      cycle++;
      drive_idle_randoms();
      first  = $urandom_range(bags.size() - 1);
      second = -1;
      if (first + 1 < bags.size() && $urandom_range(3) != 0) second = first + 1;
      else if (first > 0 && $urandom_range(1) == 1) second = $urandom_range(first - 1);
      if (second >= 0 && $urandom_range(1) == 1) begin
        count_release_valid  = 2'b11;
        count_release_idx[0] = bags[second].idx;
        count_release_idx[1] = bags[first].idx;
      end else begin
        count_release_valid  = {second >= 0, 1'b1};
        count_release_idx[0] = bags[first].idx;
        count_release_idx[1] = second >= 0 ? bags[second].idx : '0;
      end
      mark_table[0] = bags[0].table_id[TableWidth-1:0];
      #1;
      check_outputs();
      apply_events(first, second);
      repeat ($urandom_range(
          2
      )) begin
        @(negedge clk);
        cycle++;
        drive_idle_randoms();
        #1;
        check_outputs();
        apply_events();
      end
    end
  endtask

  task automatic drive_idle_randoms();
    land_take();
    stage_valid = 1'b0;
    commit_valid = 1'b0;
    snap_take = 1'b0;
    count_release_valid = '0;
    snap_table = table_t'($urandom_range(NumTables - 1));
    info_table = table_t'($urandom_range(NumTables - 1));
    mark_table[1] = table_t'($urandom_range(NumTables - 1));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    table_span = NumTables;
    take_bias_table = -1;
    hold_commit = 1'b0;
    hold_table = '0;
    p_stage = 0;
    p_commit = 0;
    p_take = 0;
    p_release = 0;
    drive_idle();
    model_reset();
    repeat (3) @(negedge clk);

    // first cycle after reset: stage, commit and take on one table
    rst_n = 1'b1;
    cycle++;
    stage_valid = 1'b1;
    stage_table = 6'd3;
    stage_desc = random_desc();
    commit_valid = 1'b1;
    commit_table = 6'd3;
    snap_table = 6'd3;
    snap_take = 1'b1;
    #1;
    check_outputs();
    apply_events();
    settle(8);

    // takes of one table while its commit waits and as it fires
    p_take = 0;
    p_release = 0;
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      cycle++;
      drive_idle_randoms();
      commit_valid = 1'b1;
      commit_table = 6'd5;
      snap_table = 6'd5;
      snap_take = 1'b1;
      while (1) begin
        #1;
        check_outputs();
        apply_events();
        if (commit_valid && commit_ready) break;
        @(negedge clk);
        cycle++;
        drive_idle_randoms();
        commit_valid = 1'b1;
        commit_table = 6'd5;
        snap_table = 6'd5;
        snap_take = bags.size() < MaxInflight;
      end
    end
    p_release = 60;
    settle(200);

    // a commit in every cycle it can be taken, on one table with bags in flight
    table_span = 8;
    take_bias_table = 2;
    hold_commit = 1'b1;
    hold_table = 6'd2;
    p_stage = 30;
    p_take = 70;
    p_release = 40;
    run_cycles(3000);
    settle(400);
    p_release = 0;

    // neighbouring superseded versions dying together
    p_release = 90;
    p_take = 0;
    while (bags.size() != 0) settle(50);
    for (int round = 0; round < 150; round++) begin
      stack_versions(table_t'(8 + round % 3), 3 + $urandom_range(8));
      release_neighbours();
    end

    // a superseded version for every slot, then drain in random order
    take_bias_table = -1;
    while (bags.size() != 0) begin
      p_release = 80;
      settle(50);
    end
    stack_versions(6'd7, MaxInflight);
    if (bags.size() != MaxInflight) fail("stack did not fill every slot");
    table_span = NumTables;
    p_stage = 10;
    p_commit = 40;
    p_take = 0;
    p_release = 0;
    run_cycles(300);
    p_take = 60;
    p_release = 60;
    run_cycles(2000);

    // open random traffic with a reset in the middle
    table_span = 12;
    take_bias_table = 4;
    p_stage = 20;
    p_commit = 30;
    p_take = 50;
    p_release = 45;
    run_cycles(20000);
    do_reset(3);
    run_cycles(20000);

    table_span = NumTables;
    take_bias_table = -1;
    run_cycles(20000);
    for (int s = 0; s < 4; s++) begin
      while (bags.size() != 0) begin
        p_release = 90;
        p_take = 0;
        settle(50);
      end
      stack_versions(table_t'($urandom_range(NumTables - 1)), MaxInflight - s);
      p_take = 50;
      p_release = 50;
      p_commit = 50;
      run_cycles(3000);
    end

    while (bags.size() != 0) begin
      p_release = 90;
      p_take = 0;
      settle(50);
    end
    settle(10);
    for (int t = 0; t < NumTables; t++) begin
      if (true_watermark(t) != current[t]) fail("model did not drain");
    end
    $display("reuse %0d, neighbour pairs %0d, retag of head %0d, pool full %0d", seen_reuse,
             seen_pair, seen_retag_head, seen_full);
    $display("usable snapshots %0d, unusable %0d", seen_usable, seen_unusable);
    if (seen_reuse == 0 || seen_pair == 0 || seen_full == 0) fail("corner cases not reached");
    if (seen_usable < 100 || seen_unusable < 100) fail("descriptor check outcomes not reached");
    $display("PASS tb_mrb_tblver");
    $finish;
  end

endmodule

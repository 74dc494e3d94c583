module mrb_tblver_formal
  import mrb_pkg::*;
#(
    localparam int unsigned ReleaseLanes = 2
) (
    input logic clk,
    input logic stage_valid,
    input table_t stage_table,
    input tbl_desc_t stage_desc,
    input logic commit_valid,
    input table_t commit_table,
    input table_t info_table,
    input table_t snap_table,
    input logic snap_take,
    input logic [ReleaseLanes-1:0] release_valid,
    input logic [ReleaseLanes-1:0] release_bag,
    input table_t [NumPorts-1:0] mark_table
);

  // two tables, one slot per pipe and the smallest count pool that the sizing rule allows
  function automatic mrb_cfg_t formal_cfg();
    mrb_cfg_t cfg;
    cfg = MrbDefaultCfg;
    cfg.num_tables = 2;
    cfg.slots_per_pipe = 1;
    cfg.count_entries = 4;
    return cfg;
  endfunction

  // the descriptor check of the specification
  function automatic logic desc_ok(input tbl_desc_t desc);
    logic [15:0] bytes;
    case (desc.fmt)
      FmtFp32: bytes = 16'(desc.dim) * 16'd4;
      FmtBf16, FmtFp16: bytes = 16'(desc.dim) * 16'd2;
      FmtInt8: bytes = 16'(desc.dim) + 16'd4;
      default: bytes = 16'(desc.dim) / 16'd2 + 16'd4;
    endcase
    return desc.dim >= 10'd8 && desc.dim <= 10'd512 && desc.dim % 10'd8 == '0 &&
        desc.fmt <= FmtInt4 && desc.stride % 16'd64 == '0 && desc.stride >= bytes;
  endfunction

  localparam mrb_cfg_t Cfg = formal_cfg();
  localparam int unsigned NumTables = Cfg.num_tables;
  localparam int unsigned Bags = NumPorts * Cfg.slots_per_pipe;
  localparam int unsigned CommitWait = 5;
  localparam int unsigned CommitsPerBag = 2;

  logic rst_n;
  logic reset_done_q = 1'b0;

  logic commit_ready;
  logic commit_ack;
  table_t commit_ack_table;
  version_t commit_version;
  version_t info_version;
  version_t info_retired;
  tbl_desc_t info_desc;
  logic retire_event;
  tbl_snapshot_t snap;
  logic snap_usable;
  count_idx_t [ReleaseLanes-1:0] count_release_idx;
  version_t [NumPorts-1:0] mark_version;

  // bags in flight, each with the entry, table and version of its snapshot
  logic [Bags-1:0] bag_valid_q;
  logic [Bags-1:0] bag_busy;
  logic landing_q;
  logic landing_bag_q;
  table_t landing_table_q;
  table_t snap_table_q;
  count_idx_t [Bags-1:0] bag_idx_q;
  table_t [Bags-1:0] bag_table_q;
  version_t [Bags-1:0] bag_version_q;
  logic take_bag;
  logic [Bags-1:0][1:0] bag_commits_q;
  logic commit_held_q;
  logic [2:0] commit_wait_q;
  table_t commit_table_q;
  logic commit_fire;
  logic [NumTables-1:0] commit_blocked;

  // each table's committed version and descriptor as the commit port hands them out
  version_t [NumTables-1:0] model_version_q;
  tbl_desc_t [NumTables-1:0] model_desc_q;
  tbl_desc_t [NumTables-1:0] staged_desc_q;

  // reset in the first cycle only
  always_ff @(posedge clk) reset_done_q <= 1'b1;
  assign rst_n = reset_done_q;

  // A take holds its slot from the take on, and its bag lands a cycle later with the registered
  // snapshot.
  assign bag_busy = bag_valid_q | (landing_q ? Bags'(1) << landing_bag_q : '0);
  assign take_bag = bag_busy[0];
  assign commit_fire = commit_valid && commit_ready;

  // A bag sees at most two commits of its table, so that versions compared modulo 2^32 stay
  // ordered. A commit of a table whose bag has seen two does not start.
  always_comb begin
    commit_blocked = '0;
    for (int bag = 0; bag < Bags; bag++) begin
      if (bag_valid_q[bag] && bag_commits_q[bag] == 2'(CommitsPerBag)) begin
        commit_blocked[bag_table_q[bag][0]] = 1'b1;
      end
    end
  end
  for (genvar lane = 0; lane < ReleaseLanes; lane++) begin : g_release
    assign count_release_idx[lane] = bag_idx_q[release_bag[lane]];
  end

  mrb_tblver #(
      .Cfg         (Cfg),
      .ReleaseLanes(ReleaseLanes)
  ) u_dut (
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
      .count_release_valid(release_valid),
      .count_release_idx  (count_release_idx),
      .mark_table         (mark_table),
      .mark_version       (mark_version)
  );

  // A commit is held until it is taken. A snapshot is taken only while a slot is free, and
  // each release names a different bag in flight.
  always_comb begin
    assume (32'(info_table) < NumTables && 32'(snap_table) < NumTables);
    if (!rst_n) assume (snap_table == '0);
    assume (32'(mark_table[0]) < NumTables && 32'(mark_table[1]) < NumTables);
    if (stage_valid) assume (32'(stage_table) < NumTables);
    if (commit_valid) assume (32'(commit_table) < NumTables);
    if (commit_held_q) assume (commit_valid && commit_table == commit_table_q);
    if (snap_take) assume (bag_busy != '1);
    for (int lane = 0; lane < ReleaseLanes; lane++) begin
      if (release_valid[lane]) assume (bag_valid_q[release_bag[lane]]);
    end
    if (&release_valid) assume (release_bag[0] != release_bag[1]);
    if (commit_valid && !commit_held_q) assume (!commit_blocked[commit_table[0]]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bag_valid_q <= '0;
      bag_idx_q <= '0;
      bag_table_q <= '0;
      bag_version_q <= '0;
      bag_commits_q <= '0;
      landing_q <= 1'b0;
      landing_bag_q <= 1'b0;
      landing_table_q <= '0;
      snap_table_q <= '0;
      model_version_q <= '0;
      model_desc_q <= '0;
      staged_desc_q <= '0;
      commit_held_q <= 1'b0;
      commit_wait_q <= '0;
      commit_table_q <= '0;
    end else begin
      for (int lane = 0; lane < ReleaseLanes; lane++) begin
        if (release_valid[lane]) bag_valid_q[release_bag[lane]] <= 1'b0;
      end
      for (int bag = 0; bag < Bags; bag++) begin
        if (commit_fire && commit_table == bag_table_q[bag]) begin
          bag_commits_q[bag] <= bag_commits_q[bag] + 1'b1;
        end
      end
      landing_q <= snap_take;
      landing_bag_q <= take_bag;
      landing_table_q <= snap_table;
      snap_table_q <= snap_table;
      if (landing_q) begin
        bag_valid_q[landing_bag_q] <= 1'b1;
        bag_idx_q[landing_bag_q] <= snap.count_idx;
        bag_table_q[landing_bag_q] <= landing_table_q;
        bag_version_q[landing_bag_q] <= snap.version;
        bag_commits_q[landing_bag_q] <= 2'(commit_fire && commit_table == landing_table_q);
      end

      // a stage in the cycle of the commit is part of it
      for (int t = 0; t < NumTables; t++) begin
        if (stage_valid && stage_table == table_t'(t)) staged_desc_q[t] <= stage_desc;
        if (commit_fire && commit_table == table_t'(t)) begin
          model_version_q[t] <= model_version_q[t] + 1'b1;
          model_desc_q[t] <= stage_valid && stage_table == table_t'(t) ? stage_desc :
              staged_desc_q[t];
        end
      end
      commit_held_q <= commit_valid && !commit_ready;
      if (!commit_valid || commit_ready) begin
        commit_wait_q <= '0;
      end else if (commit_wait_q != '1) begin
        commit_wait_q <= commit_wait_q + 1'b1;
      end
      commit_table_q <= commit_table;
    end
  end

  // Invariants that tie the shadow bags to the count pool, so that induction closes. An entry is
  // free, dead, the current entry of its table, or superseded with bags still counted on it. The
  // planted fault runs leave them out, so that a fault is seen by the property it breaks.
  localparam int unsigned NumEntries = Cfg.count_entries;

`ifndef TBLVER_PROPERTIES_ONLY
  logic [NumEntries-1:0][2:0] bags_on;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      bags_on[e] = '0;
      for (int bag = 0; bag < Bags; bag++) begin
        if (bag_valid_q[bag] && bag_idx_q[bag] == count_idx_t'(e)) bags_on[e] = bags_on[e] + 1'b1;
      end
      if (landing_q && snap.count_idx == count_idx_t'(e)) bags_on[e] = bags_on[e] + 1'b1;
    end
  end

  for (genvar e = 0; e < NumEntries; e++) begin : g_entry_match
    count_match :
    assert property (@(posedge clk) !rst_n || u_dut.count_q[e] == 12'(bags_on[e]));
    free_not_dead :
    assert property (@(posedge clk) !rst_n || !(u_dut.free_q[e] && u_dut.dead_q[e]));
    dead_empty :
    assert property (@(posedge clk) !rst_n || !u_dut.dead_q[e] ||
      u_dut.superseded_q[e] && u_dut.count_q[e] == '0);
    superseded_counted :
    assert property (@(posedge clk) !rst_n || u_dut.free_q[e] || u_dut.dead_q[e] ||
      !u_dut.superseded_q[e] || u_dut.count_q[e] != '0);
    live_is_current :
    assert property (@(posedge clk) !rst_n || u_dut.free_q[e] || u_dut.superseded_q[e] ||
      32'(u_dut.owner_q[e]) < NumTables && 32'(u_dut.current_q[u_dut.owner_q[e][0]]) == e);
  end

  for (genvar t = 0; t < NumTables; t++) begin : g_table_match
    current_match :
    assert property (@(posedge clk) !rst_n || !u_dut.free_q[u_dut.current_q[t]] &&
      !u_dut.dead_q[u_dut.current_q[t]] && !u_dut.superseded_q[u_dut.current_q[t]] &&
      u_dut.owner_q[u_dut.current_q[t]] == table_t'(t));
  end

  for (genvar bag = 0; bag < Bags; bag++) begin : g_bag_match
    bag_match :
    assert property (@(posedge clk) !rst_n || !bag_valid_q[bag] ||
      32'(bag_idx_q[bag]) < NumEntries && 32'(bag_table_q[bag]) < NumTables &&
      u_dut.owner_q[bag_idx_q[bag][1:0]] == bag_table_q[bag]);
    bag_current :
    assert property (@(posedge clk) !rst_n || !bag_valid_q[bag] ||
      bag_idx_q[bag] != count_idx_t'(u_dut.current_q[bag_table_q[bag][0]]) ||
      bag_version_q[bag] == u_dut.version_q[bag_table_q[bag][0]]);
    bag_commits_match :
    assert property (@(posedge clk) !rst_n || !bag_valid_q[bag] ||
      bag_commits_q[bag] <= 2'(CommitsPerBag) &&
      model_version_q[bag_table_q[bag][0]] - bag_version_q[bag] == 32'(bag_commits_q[bag]) &&
      (bag_idx_q[bag] == count_idx_t'(u_dut.current_q[bag_table_q[bag][0]])) ==
      (bag_commits_q[bag] == '0));
  end

  for (genvar t = 0; t < NumTables; t++) begin : g_model_match
    version_match :
    assert property (@(posedge clk) !rst_n || u_dut.version_q[t] == model_version_q[t]);
    desc_match :
    assert property (@(posedge clk) !rst_n || (u_dut.written_q[t] ?
      u_dut.u_snap_desc.memory_q[t] == model_desc_q[t] : model_desc_q[t] == '0));
    usable_match :
    assert property (@(posedge clk) !rst_n || u_dut.usable_q[t] == desc_ok(model_desc_q[t]));
    shadow_match :
    assert property (@(posedge clk) !rst_n || (u_dut.staged_q[t] ?
      u_dut.u_shadow.memory_q[t] == staged_desc_q[t] : staged_desc_q[t] == '0));
  end

  // the registered snapshot against the table state it was read from
  snap_match :
  assert property (@(posedge clk) !rst_n || 32'(snap_table_q) < NumTables &&
    32'(snap.count_idx) == 32'(u_dut.current_q[snap_table_q[0]]) &&
    snap.version == u_dut.version_q[snap_table_q[0]] &&
    (!landing_q || landing_table_q == snap_table_q && !bag_valid_q[landing_bag_q]));
  snap_desc_match :
  assert property (@(posedge clk) !rst_n || (u_dut.snap_new_q ?
    u_dut.snap_new_desc_q == model_desc_q[snap_table_q[0]] :
    u_dut.snap_written_q == u_dut.written_q[snap_table_q[0]] &&
    u_dut.u_snap_desc.rdata == u_dut.u_snap_desc.memory_q[snap_table_q[0]]));
  commit_desc_match :
  assert property (@(posedge clk) !rst_n || !u_dut.commit_pending_q ||
    (u_dut.bypass_valid_q ? u_dut.bypass_desc_q == staged_desc_q[commit_table_q[0]] :
    u_dut.commit_staged_q ? u_dut.u_shadow.rdata == staged_desc_q[commit_table_q[0]] :
    staged_desc_q[commit_table_q[0]] == '0));

  unlink_match :
  assert property (@(posedge clk) !rst_n || !u_dut.unlink_valid_q ||
    u_dut.dead_q[u_dut.unlink_idx_q] && !u_dut.free_q[u_dut.unlink_idx_q]);
  alloc_match :
  assert property (@(posedge clk) !rst_n || !u_dut.alloc_found_q || u_dut.free_q[u_dut.alloc_idx_q]);
  commit_match :
  assert property (@(posedge clk) !rst_n || u_dut.commit_pending_q == commit_held_q &&
    (commit_wait_q != '0) == commit_held_q);
  commit_tail_match :
  assert property (@(posedge clk) !rst_n || !u_dut.commit_pending_q ||
    u_dut.commit_table_q == commit_table_q && 32'(commit_table_q) < NumTables &&
    u_dut.commit_tail_q == u_dut.current_q[commit_table_q[0]]);
`endif

  // Properties, checked as a bag lands with its snapshot. Bags of one version count on one entry
  // when each lands on the entry of the bags of its version already in flight.
  for (genvar bag = 0; bag < Bags; bag++) begin : g_bag
    entry_exclusive :
    assert property (@(posedge clk)
      !rst_n || !landing_q || !bag_valid_q[bag] || bag_idx_q[bag] != snap.count_idx ||
      bag_table_q[bag] == landing_table_q && bag_version_q[bag] == snap.version);
    entry_of_landing :
    assert property (@(posedge clk)
      !rst_n || !landing_q || !bag_valid_q[bag] || bag_table_q[bag] != landing_table_q ||
      bag_version_q[bag] != snap.version || bag_idx_q[bag] == snap.count_idx);
    release_live :
    assert property (@(posedge clk) !rst_n || !bag_valid_q[bag] ||
      !u_dut.free_q[bag_idx_q[bag][1:0]] && !u_dut.dead_q[bag_idx_q[bag][1:0]]);
  end

  // a snapshot is the version of its table after the commits of its take cycle
  snap_one_version :
  assert property (@(posedge clk) !rst_n || snap.version == model_version_q[snap_table_q[0]]);

  // the descriptor of a snapshot is the one its version was committed with
  snap_one_desc :
  assert property (@(posedge clk) !rst_n || snap.desc == model_desc_q[snap_table_q[0]]);

  // the descriptor check beside a snapshot is the check of its descriptor
  snap_one_usable :
  assert property (@(posedge clk) !rst_n || snap_usable == desc_ok(model_desc_q[snap_table_q[0]]));

`ifdef TBLVER_RETIRE
  // Each table's live entries form a list from its head to its current entry in version order,
  // the watermark is the head's version, and a bag's version is its entry's, so the watermark
  // never passes a bag in flight. Entries 0 and 1 start at version 0 without a store write.
  localparam int unsigned AgeLimit = 8;

  version_t [NumEntries-1:0] entry_version_q;
  logic [NumEntries-1:0] entry_stored_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_version_q <= '0;
      entry_stored_q  <= '0;
    end else if (u_dut.commit_fire) begin
      entry_version_q[u_dut.commit_entry] <= u_dut.commit_next_version;
      entry_stored_q[u_dut.commit_entry]  <= 1'b1;
    end
  end

  function automatic logic live(input int e);
    return !u_dut.free_q[e];
  endfunction

  function automatic version_t age(input int e);
    return u_dut.version_q[u_dut.owner_q[e][0]] - entry_version_q[e];
  endfunction

  for (genvar e = 0; e < NumEntries; e++) begin : g_entry_order
    version_stored :
    assert property (@(posedge clk) !rst_n || !entry_stored_q[e] ||
      u_dut.u_version.memory_q[e] == entry_version_q[e]);
    version_unstored :
    assert property (@(posedge clk) !rst_n || entry_stored_q[e] || !live(e) ||
      e < NumTables && entry_version_q[e] == '0 && e == 32'(u_dut.head_q[u_dut.owner_q[e][0]]));
    live_owner :
    assert property (@(posedge clk) !rst_n || !live(e) || 32'(u_dut.owner_q[e]) < NumTables);
    live_young :
    assert property (@(posedge clk) !rst_n || !live(e) || 32'(age(e)) < AgeLimit);
    counted_young :
    assert property (@(posedge clk) !rst_n || !live(e) || u_dut.count_q[e] == '0 ||
      32'(age(e)) <= CommitsPerBag + 1);
    link_back :
    assert property (@(posedge clk) !rst_n || !live(e) ||
      e == 32'(u_dut.head_q[u_dut.owner_q[e][0]]) ||
      live(32'(u_dut.prev_q[e])) && u_dut.owner_q[u_dut.prev_q[e]] == u_dut.owner_q[e] &&
      32'(u_dut.next_q[u_dut.prev_q[e]]) == e && age(32'(u_dut.prev_q[e])) > age(e));
    link_forward :
    assert property (@(posedge clk) !rst_n || !live(e) ||
      e == 32'(u_dut.current_q[u_dut.owner_q[e][0]]) ||
      live(32'(u_dut.next_q[e])) && u_dut.owner_q[u_dut.next_q[e]] == u_dut.owner_q[e] &&
      32'(u_dut.prev_q[u_dut.next_q[e]]) == e);
    head_oldest :
    assert property (@(posedge clk) !rst_n || !live(e) ||
      age(32'(u_dut.head_q[u_dut.owner_q[e][0]])) >= age(e));
  end

  for (genvar t = 0; t < NumTables; t++) begin : g_table_order
    version_current :
    assert property (@(posedge clk) !rst_n || entry_version_q[u_dut.current_q[t]] == u_dut.version_q[t]);
    head_live :
    assert property (@(posedge clk) !rst_n || live(32'(u_dut.head_q[t])) &&
      u_dut.owner_q[u_dut.head_q[t]] == table_t'(t));
    watermark_head :
    assert property (@(posedge clk) !rst_n ||
      (u_dut.refresh_valid_q && u_dut.refresh_table_q == table_t'(t) ?
      u_dut.u_version.rdata == entry_version_q[u_dut.head_q[t]] &&
      32'(entry_version_q[u_dut.head_q[t]] - u_dut.retired_q[t]) < AgeLimit :
      u_dut.retired_q[t] == entry_version_q[u_dut.head_q[t]]));
  end

  for (genvar bag = 0; bag < Bags; bag++) begin : g_bag_order
    bag_version_entry :
    assert property (@(posedge clk) !rst_n || !bag_valid_q[bag] ||
      entry_version_q[bag_idx_q[bag][1:0]] == bag_version_q[bag]);
  end
  landing_version_entry :
  assert property (@(posedge clk) !rst_n || !landing_q ||
    entry_version_q[snap.count_idx[1:0]] == snap.version);
`endif

  // The watermark comes from the linked count entries and their versions. The TBLVER_RETIRE
  // invariants tie them to the bags for an induction that has not closed, so the bounded run
  // checks that the watermark never passes the version of a bag in flight or landing.
`ifdef TBLVER_BOUNDED
  for (genvar bag = 0; bag < Bags; bag++) begin : g_retire
    retire_zero :
    assert property (@(posedge clk) !rst_n || !bag_valid_q[bag] || info_table != bag_table_q[bag] ||
      32'(bag_version_q[bag] - info_retired) < 32'h8000_0000);
  end
  retire_landing :
  assert property (@(posedge clk) !rst_n || !landing_q || info_table != landing_table_q ||
    32'(snap.version - info_retired) < 32'h8000_0000);
`endif

  commit_progress :
  assert property (@(posedge clk) !rst_n || commit_wait_q < CommitWait);

endmodule

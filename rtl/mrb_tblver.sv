module mrb_tblver
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter int unsigned ReleaseLanes = 2
) (
    input logic clk,
    input logic rst_n,
    input logic stage_valid,
    input table_t stage_table,
    input tbl_desc_t stage_desc,
    input logic commit_valid,
    input table_t commit_table,
    output logic commit_ready,
    output logic commit_ack,
    output table_t commit_ack_table,
    output version_t commit_version,
    input table_t info_table,
    output version_t info_version,
    output version_t info_retired,
    output tbl_desc_t info_desc,
    output logic retire_event,
    input table_t snap_table,
    output tbl_snapshot_t snap,
    output logic snap_usable,
    input logic snap_take,
    input logic [ReleaseLanes-1:0] count_release_valid,
    input count_idx_t [ReleaseLanes-1:0] count_release_idx,
    input table_t [NumPorts-1:0] mark_table,
    output version_t [NumPorts-1:0] mark_version
);

  localparam int unsigned NumTables = Cfg.num_tables;
  localparam int unsigned NumEntries = Cfg.count_entries;
  localparam int unsigned EntryWidth = $clog2(NumEntries);
  localparam int unsigned BagCountWidth = 12;
  localparam int unsigned AckBound = 64;
  localparam int unsigned AckWaitWidth = $clog2(AckBound + 1);
  localparam int unsigned TailLowWidth = $clog2(ReleaseLanes + 3);

  typedef logic [BagCountWidth-1:0] bag_total_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [NumEntries-1:0] entry_mask_t;
  typedef logic [TailLowWidth-1:0] tail_low_t;

  function automatic entry_mask_t entry_bit(input entry_t entry);
    entry_mask_t mask;
    mask = '0;
    mask[entry] = 1'b1;
    return mask;
  endfunction

  function automatic logic desc_usable(input row_fmt_e fmt, input dim_t dim, input stride_t stride);
    logic dim_ok;
    logic fmt_ok;
    logic stride_ok;
    dim_ok = dim >= dim_t'(MinDim) && dim <= dim_t'(MaxDim) && dim[2:0] == '0;
    fmt_ok = fmt <= FmtInt4;
    stride_ok = stride[5:0] == '0 && 16'(row_bytes(fmt, dim)) <= stride;
    return dim_ok && fmt_ok && stride_ok;
  endfunction

  function automatic tail_low_t tail_low(input bag_total_t count);
    return count > bag_total_t'(ReleaseLanes) ? tail_low_t'(ReleaseLanes + 1) : tail_low_t'(count);
  endfunction

  // per table, the active descriptors are in the RAMs
  logic [NumTables-1:0] written_q;
  version_t version_q[NumTables];
  version_t retired_q[NumTables];
  entry_t current_q[NumTables];
  entry_t head_q[NumTables];
  logic [NumTables-1:0] staged_q;
  logic [NumTables-1:0] usable_q;

  // per count entry
  bag_total_t count_q[NumEntries];
  bag_total_t count_d[NumEntries];
  tail_low_t count_low[NumEntries];
  entry_t prev_q[NumEntries];
  entry_t next_q[NumEntries];
  table_t owner_q[NumEntries];
  entry_mask_t superseded_q;
  entry_mask_t free_q;
  entry_mask_t dead_q;
  entry_mask_t dies;

  // commit pipeline
  logic commit_start;
  logic commit_fire;
  logic commit_pending_q;
  table_t commit_table_q;
  entry_t commit_tail_q;
  entry_t start_tail;
  tail_low_t start_releases;
  logic start_take;
  logic start_clear;
  tail_low_t tail_releases;
  logic take_tail;
  logic [ReleaseLanes-1:0] release_start;
  logic [ReleaseLanes-1:0] release_tail;
  logic tail_clear;
  logic commit_pending_next;
  logic commit_ready_q;
  logic commit_staged_q;
  logic bypass_valid_q;
  tbl_desc_t bypass_desc_q;
  tbl_desc_t shadow_rdata;
  tbl_desc_t commit_desc;
  logic commit_usable;
  version_t commit_next_version;
  logic commit_retag;
  logic commit_alloc;
  entry_t commit_head;
  entry_t alloc_idx_q;
  logic alloc_found_q;
  entry_t alloc_keep_idx;
  entry_t alloc_next_idx;
  logic alloc_next_found;
  logic commit_ack_q;
  table_t commit_ack_table_q;
  version_t commit_version_q;

  // takes and releases
  logic take_new;
  entry_t commit_entry;
  entry_t take_idx;
  entry_t [ReleaseLanes-1:0] release_idx;

  // unlinking, one dead entry per cycle
  entry_t unlink_pick;
  logic unlink_any;
  logic unlink_valid_q;
  entry_t unlink_idx_q;
  table_t unlink_table;
  logic unlink_head;
  entry_t unlink_left;
  entry_t unlink_right;

  // watermark refresh
  logic refresh_valid;
  logic refresh_valid_q;
  table_t refresh_table_q;
  version_t refresh_version;
  logic watermark_to_new;
  logic retire_event_q;
  logic advance;

  // table reads
  version_t snap_version;
  entry_t snap_current;

  // registered snapshot and descriptor reads
  tbl_desc_t snap_rdata;
  tbl_desc_t info_rdata;
  version_t snap_version_q;
  count_idx_t snap_idx_q;
  logic snap_written_q;
  logic snap_new_q;
  tbl_desc_t snap_new_desc_q;
  logic snap_usable_q;
  logic info_written_q;

  mrb_tblver_select #(
      .Cfg(Cfg)
  ) u_select (
      .table_version(version_q),
      .table_retired(retired_q),
      .table_current(current_q),
      .snap_table   (snap_table),
      .snap_version (snap_version),
      .snap_current (snap_current),
      .info_table   (info_table),
      .info_version (info_version),
      .info_retired (info_retired),
      .mark_table   (mark_table),
      .mark_version (mark_version)
  );

  assign commit_ack = commit_ack_q;
  assign commit_ack_table = commit_ack_table_q;
  assign commit_version = commit_version_q;
  assign retire_event = retire_event_q;

  // shadow descriptors
  mrb_ram_1r1w #(
      .Width($bits(tbl_desc_t)),
      .Depth(NumTables)
  ) u_shadow (
      .clk         (clk),
      .read_enable (commit_start),
      .read_addr   (commit_table),
      .rdata       (shadow_rdata),
      .write_enable(stage_valid),
      .write_addr  (stage_table),
      .wdata       (stage_desc)
  );

  // A take in the cycle that its table's commit fires counts on the new version, and the
  // snapshot register takes the new version and descriptor. The old entry then sees no take in
  // that cycle, so a retag never meets a take of the version it retires.
  assign take_new = commit_fire && snap_table == commit_table_q;
  assign commit_entry = commit_alloc ? alloc_idx_q : commit_tail_q;
  assign take_idx = take_new ? commit_entry : snap_current;

  // active descriptors, one copy for the snapshot and one for register reads
  mrb_ram_1r1w #(
      .Width($bits(tbl_desc_t)),
      .Depth(NumTables)
  ) u_snap_desc (
      .clk         (clk),
      .read_enable (1'b1),
      .read_addr   (snap_table),
      .rdata       (snap_rdata),
      .write_enable(commit_fire),
      .write_addr  (commit_table_q),
      .wdata       (commit_desc)
  );

  mrb_ram_1r1w #(
      .Width($bits(tbl_desc_t)),
      .Depth(NumTables)
  ) u_info_desc (
      .clk         (clk),
      .read_enable (1'b1),
      .read_addr   (info_table),
      .rdata       (info_rdata),
      .write_enable(commit_fire),
      .write_addr  (commit_table_q),
      .wdata       (commit_desc)
  );

  // A table never committed since reset reads as zero, because the RAMs are not reset. A
  // snapshot taken as its table commits gets the new descriptor from a register, because the
  // RAM returns the old row.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_version_q <= '0;
      snap_idx_q <= '0;
      snap_written_q <= 1'b0;
      snap_new_q <= 1'b0;
      snap_usable_q <= 1'b0;
      info_written_q <= 1'b0;
    end else begin
      snap_version_q <= take_new ? commit_next_version : snap_version;
      snap_idx_q <= count_idx_t'(take_idx);
      snap_written_q <= written_q[snap_table];
      snap_new_q <= take_new;
      snap_usable_q <= take_new ? commit_usable : written_q[snap_table] && usable_q[snap_table];
      info_written_q <= written_q[info_table];
    end
  end

  always_ff @(posedge clk) begin
    if (take_new) snap_new_desc_q <= commit_desc;
  end

  assign snap.desc = snap_new_q ? snap_new_desc_q : snap_written_q ? snap_rdata : '0;
  assign snap.version = snap_version_q;
  assign snap.count_idx = snap_idx_q;
  assign snap_usable = snap_usable_q;
  assign info_desc = info_written_q ? info_rdata : '0;

  // count updates and the free and dead entry searches
  for (genvar lane = 0; lane < ReleaseLanes; lane++) begin : g_release
    assign release_idx[lane]   = entry_t'(count_release_idx[lane]);
    assign release_start[lane] = count_release_valid[lane] && release_idx[lane] == start_tail;
    assign release_tail[lane]  = count_release_valid[lane] && release_idx[lane] == commit_tail_q;
  end

  mrb_tblver_entries #(
      .Cfg         (Cfg),
      .ReleaseLanes(ReleaseLanes),
      .CountWidth  (BagCountWidth)
  ) u_entries (
      .count           (count_q),
      .superseded      (superseded_q),
      .free            (free_q),
      .dead            (dead_q),
      .take_valid      (snap_take),
      .take_idx        (take_idx),
      .release_valid   (count_release_valid),
      .release_idx     (release_idx),
      .alloc_idx       (alloc_idx_q),
      .unlink_valid    (unlink_valid_q),
      .unlink_idx      (unlink_idx_q),
      .count_next      (count_d),
      .dies            (dies),
      .alloc_keep_idx  (alloc_keep_idx),
      .alloc_next_idx  (alloc_next_idx),
      .alloc_next_found(alloc_next_found),
      .unlink_pick     (unlink_pick),
      .unlink_any      (unlink_any)
  );

  // commit handshake, shadow read then copy; a commit that needs an entry
  // waits for one to show in the allocation register
  assign commit_start = commit_valid && !commit_pending_q;
  assign commit_fire = commit_valid && commit_ready_q;
  assign commit_ready = commit_ready_q;
  assign commit_next_version = version_q[commit_table_q] + 1'b1;
  assign commit_pending_next = commit_start || (commit_pending_q && !commit_fire);

  // While a commit is pending its old entry is still the table's current
  // entry, and no other table's, so a take hits it exactly when the take is
  // for the committing table and the commit does not fire.
  assign take_tail = snap_take && snap_table == commit_table_q && !commit_fire;

  // releases of the old entry, and of the table's current entry as a commit starts
  always_comb begin
    start_releases = '0;
    tail_releases  = '0;
    for (int lane = 0; lane < ReleaseLanes; lane++) begin
      start_releases = start_releases + tail_low_t'(release_start[lane]);
      tail_releases  = tail_releases + tail_low_t'(release_tail[lane]);
    end
  end

  // An entry is empty after this cycle when no take reaches it and its releases match its
  // count, because a take never meets the releases that empty an entry. The counts are clipped
  // above the lane count, so the release inputs pass a few narrow gates and never the adders or
  // the count select.
  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      count_low[e] = tail_low(count_q[e]);
    end
  end

  assign start_tail  = current_q[commit_table];
  assign start_take  = snap_take && snap_table == commit_table;
  assign start_clear = !start_take && count_low[start_tail] == start_releases;
  assign tail_clear  = count_low[commit_tail_q] == tail_releases;

  always_comb begin
    if (stage_valid && stage_table == commit_table_q) begin
      commit_desc = stage_desc;
    end else if (bypass_valid_q) begin
      commit_desc = bypass_desc_q;
    end else if (commit_staged_q) begin
      commit_desc = shadow_rdata;
    end else begin
      commit_desc = '0;
    end
  end

  // The descriptor check is made as a descriptor is committed and kept per table, so a
  // snapshot carries its result from a register instead of the reader checking the RAM data.
  assign commit_usable = desc_usable(commit_desc.fmt, commit_desc.dim, commit_desc.stride);

  // An old version with no bags keeps its entry, retagged with the new version.
  // Freeing it and allocating another in the same cycle would need one entry
  // more than the pool holds when every slot has a superseded bag.
  assign commit_retag = commit_fire && tail_clear;
  assign commit_alloc = commit_fire && !commit_retag;

  assign unlink_table = owner_q[unlink_idx_q];
  assign unlink_head = head_q[unlink_table] == unlink_idx_q;
  assign unlink_left = prev_q[unlink_idx_q];
  assign unlink_right = next_q[unlink_idx_q];

  // head of the committing table after this cycle's unlink
  assign commit_head = unlink_valid_q && unlink_head && unlink_table == commit_table_q ?
      unlink_right : head_q[commit_table_q];

  assign watermark_to_new = commit_retag && commit_head == commit_tail_q;

  // A new head's version is read from the version store and lands a cycle
  // later. A retag of that same entry in this cycle writes the watermark
  // directly instead, because the store would return the old version.
  assign refresh_valid = unlink_valid_q && unlink_head &&
      !(commit_retag && unlink_right == commit_tail_q);

  mrb_ram_1r1w #(
      .Width($bits(version_t)),
      .Depth(NumEntries)
  ) u_version (
      .clk         (clk),
      .read_enable (refresh_valid),
      .read_addr   (unlink_right),
      .rdata       (refresh_version),
      .write_enable(commit_fire),
      .write_addr  (commit_entry),
      .wdata       (commit_next_version)
  );

  assign advance = watermark_to_new ||
      (refresh_valid_q && refresh_version != retired_q[refresh_table_q]);

  // commit control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q   <= 1'b0;
      commit_ready_q     <= 1'b0;
      commit_table_q     <= '0;
      commit_tail_q      <= '0;
      commit_staged_q    <= 1'b0;
      bypass_valid_q     <= 1'b0;
      bypass_desc_q      <= '0;
      commit_ack_q       <= 1'b0;
      commit_ack_table_q <= '0;
      commit_version_q   <= '0;
      staged_q           <= '0;
      retire_event_q     <= 1'b0;
      alloc_idx_q        <= '0;
      alloc_found_q      <= 1'b0;
    end else begin
      commit_pending_q <= commit_pending_next;

      // ready once an entry is free or the old version has no bags left
      commit_ready_q <= commit_pending_next &&
          (free_q != '0 || (commit_start ? start_clear : !take_tail && tail_clear));
      if (commit_start) begin
        commit_table_q  <= commit_table;
        commit_tail_q   <= start_tail;
        commit_staged_q <= staged_q[commit_table];
        bypass_valid_q  <= stage_valid && stage_table == commit_table;
        bypass_desc_q   <= stage_desc;
      end else begin
        if (stage_valid && stage_table == commit_table_q) begin
          bypass_valid_q <= 1'b1;
          bypass_desc_q  <= stage_desc;
        end
      end
      commit_ack_q <= commit_fire;
      if (commit_fire) begin
        commit_ack_table_q <= commit_table_q;
        commit_version_q   <= commit_next_version;
      end
      if (stage_valid) staged_q[stage_table] <= 1'b1;
      retire_event_q <= advance;
      alloc_idx_q    <= commit_alloc ? alloc_next_idx : alloc_keep_idx;
      alloc_found_q  <= commit_alloc ? alloc_next_found : free_q != '0;
    end
  end

  // table state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      usable_q  <= '0;
      for (int t = 0; t < NumTables; t++) begin
        version_q[t] <= '0;
        retired_q[t] <= '0;
        current_q[t] <= entry_t'(t);
        head_q[t]    <= entry_t'(t);
      end
    end else begin
      if (commit_fire) begin
        written_q[commit_table_q] <= 1'b1;
        usable_q[commit_table_q]  <= commit_usable;
        version_q[commit_table_q] <= commit_next_version;
      end
      if (commit_alloc) current_q[commit_table_q] <= alloc_idx_q;
      if (unlink_valid_q && unlink_head) head_q[unlink_table] <= unlink_right;

      // the retag is newer than a refresh landing in the same cycle
      if (refresh_valid_q) retired_q[refresh_table_q] <= refresh_version;
      if (watermark_to_new) retired_q[commit_table_q] <= commit_next_version;
    end
  end

  // count entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NumEntries; e++) begin
        count_q[e] <= '0;
        prev_q[e]  <= '0;
        next_q[e]  <= '0;
        owner_q[e] <= e < NumTables ? table_t'(e) : '0;
        free_q[e]  <= e >= NumTables;
      end
      superseded_q    <= '0;
      dead_q          <= '0;
      unlink_valid_q  <= 1'b0;
      unlink_idx_q    <= '0;
      refresh_valid_q <= 1'b0;
      refresh_table_q <= '0;
    end else begin
      for (int e = 0; e < NumEntries; e++) begin
        count_q[e] <= count_d[e];
      end

      // a dead entry returns to the pool once its neighbours are linked
      dead_q <= (dead_q | dies) & ~(unlink_valid_q ? entry_bit(unlink_idx_q) : '0);
      unlink_valid_q <= unlink_any;
      unlink_idx_q <= unlink_pick;

      if (unlink_valid_q) begin
        free_q[unlink_idx_q] <= 1'b1;
        if (!unlink_head) next_q[unlink_left] <= unlink_right;
        prev_q[unlink_right] <= unlink_left;
      end

      if (commit_alloc) begin
        free_q[alloc_idx_q]         <= 1'b0;
        owner_q[alloc_idx_q]        <= commit_table_q;
        prev_q[alloc_idx_q]         <= commit_tail_q;
        next_q[commit_tail_q]       <= alloc_idx_q;
        superseded_q[alloc_idx_q]   <= 1'b0;
        superseded_q[commit_tail_q] <= 1'b1;
      end

      refresh_valid_q <= refresh_valid;
      refresh_table_q <= unlink_table;
    end
  end

`ifndef SYNTHESIS
  logic [AckWaitWidth-1:0] ack_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_wait_q <= '0;
    end else if (!commit_valid || commit_fire) begin
      ack_wait_q <= '0;
    end else if (ack_wait_q != AckWaitWidth'(AckBound)) begin
      ack_wait_q <= ack_wait_q + 1'b1;
    end
  end

  initial begin
    assert (ReleaseLanes >= 1)
    else $fatal(1, "mrb_tblver: no release lane");
    assert (NumEntries >= NumTables + NumPorts * Cfg.slots_per_pipe)
    else $fatal(1, "mrb_tblver: count pool smaller than tables plus slots");
  end

  function automatic bag_total_t releases_to(input entry_t entry);
    bag_total_t total;
    total = '0;
    for (int lane = 0; lane < ReleaseLanes; lane++) begin
      total = total + bag_total_t'(count_release_valid[lane] && release_idx[lane] == entry);
    end
    return total;
  endfunction

  mrb_tblver_commit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_ready |=> commit_valid && $stable(
      commit_table
  ));
  mrb_tblver_commit_table_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_fire |-> commit_table == commit_table_q);
  mrb_tblver_commit_acked :
  assert property (@(posedge clk) disable iff (!rst_n) commit_fire |=> commit_ack);
  mrb_tblver_commit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ack_wait_q < AckWaitWidth'(AckBound - 2));
  mrb_tblver_take_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_pending_q && !commit_fire |-> take_tail == (snap_take && take_idx == commit_tail_q));
  mrb_tblver_ready_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_ready |-> commit_pending_q && (alloc_found_q || count_q[commit_tail_q] == '0));
  mrb_tblver_start_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_start |-> start_clear == (count_d[start_tail] == '0));
  mrb_tblver_tail_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_pending_q && !commit_fire |->
      (!take_tail && tail_clear) == (count_d[commit_tail_q] == '0));
  mrb_tblver_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_alloc |-> alloc_found_q && free_q[alloc_idx_q]);
  mrb_tblver_table_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!stage_valid || 32'(stage_table) < NumTables) &&
      (!commit_valid || 32'(commit_table) < NumTables) &&
      (!snap_take || 32'(snap_table) < NumTables));

  for (genvar lane = 0; lane < ReleaseLanes; lane++) begin : g_release_check
    mrb_tblver_release_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_release_valid[lane] |-> !free_q[release_idx[lane]] && !dead_q[release_idx[lane]]);
    mrb_tblver_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_release_valid[lane] |-> count_q[release_idx[lane]] >= releases_to(
        release_idx[lane]
    ));
  end

  mrb_tblver_snap_usable :
  assert property (@(posedge clk) disable iff (!rst_n) snap_usable == desc_usable(
      snap.desc.fmt, snap.desc.dim, snap.desc.stride
  ));
  mrb_tblver_dies_once :
  assert property (@(posedge clk) disable iff (!rst_n) (dies & (dead_q | free_q)) == '0);
  mrb_tblver_unlink_dead :
  assert property (@(posedge clk) disable iff (!rst_n)
      unlink_valid_q |-> dead_q[unlink_idx_q] && !free_q[unlink_idx_q]);
  mrb_tblver_take_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_take |-> (!free_q[take_idx] || take_new && commit_alloc) && count_q[take_idx] != '1);
  mrb_tblver_alloc_empty :
  assert property (@(posedge clk) disable iff (!rst_n) commit_alloc |-> count_q[alloc_idx_q] == '0);
  for (genvar t = 0; t < NumTables; t++) begin : g_table_check
    version_t retired_prev_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) retired_prev_q <= '0;
      else retired_prev_q <= retired_q[t];
    end

    mrb_tblver_watermark_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(retired_q[t] - retired_prev_q) < 32'h8000_0000);
    mrb_tblver_watermark_not_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(version_q[t] - retired_q[t]) < 32'h8000_0000);
    mrb_tblver_current_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        !free_q[current_q[t]] && !superseded_q[current_q[t]] &&
        owner_q[current_q[t]] == table_t'(t));
  end
`endif

endmodule

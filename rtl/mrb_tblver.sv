module mrb_tblver
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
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
    input logic snap_take,
    input logic [NumPorts-1:0] count_release_valid,
    input count_idx_t [NumPorts-1:0] count_release_idx,
    input table_t [NumPorts-1:0] mark_table,
    output version_t [NumPorts-1:0] mark_version
);

  localparam int unsigned NumTables = Cfg.num_tables;
  localparam int unsigned NumEntries = Cfg.count_entries;
  localparam int unsigned BagCountWidth = 12;
  localparam int unsigned AckBound = 64;
  localparam int unsigned AckWaitWidth = $clog2(AckBound + 1);

  typedef logic [BagCountWidth-1:0] bag_total_t;

  // per table
  tbl_desc_t active_q[NumTables];
  version_t version_q[NumTables];
  version_t retired_q[NumTables];
  count_idx_t current_q[NumTables];
  count_idx_t head_q[NumTables];
  logic [NumTables-1:0] staged_q;

  // per count entry
  bag_total_t count_q[NumEntries];
  bag_total_t count_d[NumEntries];
  count_idx_t prev_q[NumEntries];
  count_idx_t next_q[NumEntries];
  table_t owner_q[NumEntries];
  logic [NumEntries-1:0] superseded_q;
  logic [NumEntries-1:0] free_q;

  // commit pipeline
  logic commit_start;
  logic commit_fire;
  logic commit_pending_q;
  table_t commit_table_q;
  count_idx_t commit_tail_q;
  logic commit_staged_q;
  logic bypass_valid_q;
  tbl_desc_t bypass_desc_q;
  tbl_desc_t shadow_rdata;
  tbl_desc_t commit_desc;
  version_t commit_next_version;
  logic commit_retag;
  logic commit_alloc;
  count_idx_t commit_head;
  count_idx_t alloc_idx;
  logic alloc_found;
  logic commit_ack_q;
  table_t commit_ack_table_q;
  version_t commit_version_q;

  // releases and unlinking
  count_idx_t take_idx;
  logic release_twice;
  logic [NumPorts-1:0] die;
  logic [NumPorts-1:0] unlink_valid_q;
  count_idx_t [NumPorts-1:0] unlink_idx_q;
  table_t [NumPorts-1:0] unlink_table;
  logic [NumPorts-1:0] unlink_first;
  logic [NumPorts-1:0] unlink_head;
  logic [NumPorts-1:0] unlink_after_other;
  count_idx_t [NumPorts-1:0] unlink_left;
  count_idx_t [NumPorts-1:0] unlink_right;

  // watermark refresh
  logic [NumPorts-1:0] refresh_valid;
  logic [NumPorts-1:0] refresh_valid_q;
  table_t [NumPorts-1:0] refresh_table_q;
  version_t [NumPorts-1:0] refresh_version;
  logic watermark_to_new;
  logic retire_event_q;
  logic advance;

  // snapshot and info reads
  assign snap.desc = active_q[snap_table];
  assign snap.version = version_q[snap_table];
  assign snap.count_idx = current_q[snap_table];
  assign info_version = version_q[info_table];
  assign info_retired = retired_q[info_table];
  assign info_desc = active_q[info_table];
  for (genvar p = 0; p < NumPorts; p++) begin : g_mark
    assign mark_version[p] = retired_q[mark_table[p]];
  end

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

  // commit handshake, shadow read then copy
  assign commit_start = commit_valid && !commit_pending_q;
  assign commit_ready = commit_pending_q;
  assign commit_fire = commit_valid && commit_pending_q;
  assign commit_next_version = version_q[commit_table_q] + 1'b1;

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

  // count updates
  assign take_idx = current_q[snap_table];

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      count_d[e] = count_q[e];
      if (snap_take && take_idx == count_idx_t'(e)) count_d[e] = count_d[e] + 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        if (count_release_valid[p] && count_release_idx[p] == count_idx_t'(e)) begin
          count_d[e] = count_d[e] - 1'b1;
        end
      end
    end
  end

  // a superseded entry that reaches zero dies
  assign release_twice = count_release_valid[0] && count_release_valid[1] &&
      count_release_idx[0] == count_release_idx[1];
  assign die[0] = count_release_valid[0] && superseded_q[count_release_idx[0]] &&
      count_d[count_release_idx[0]] == '0;
  assign die[1] = count_release_valid[1] && !release_twice &&
      superseded_q[count_release_idx[1]] && count_d[count_release_idx[1]] == '0;

  // free entry for a commit
  always_comb begin
    alloc_idx   = '0;
    alloc_found = 1'b0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (free_q[e]) begin
        alloc_idx   = count_idx_t'(e);
        alloc_found = 1'b1;
      end
    end
  end

  // An old version with no bags keeps its entry, retagged with the new version.
  // Freeing it and allocating another in the same cycle would need one entry
  // more than the pool holds when every slot has a superseded bag.
  assign commit_retag = commit_fire && count_d[commit_tail_q] == '0;
  assign commit_alloc = commit_fire && !commit_retag;

  // unlink dead entries, one cycle after they die
  always_comb begin
    for (int i = 0; i < NumPorts; i++) begin
      unlink_table[i] = owner_q[unlink_idx_q[i]];
      unlink_first[i] = head_q[unlink_table[i]] == unlink_idx_q[i];
      unlink_after_other[i] = unlink_valid_q[NumPorts-1-i] && !unlink_first[i] &&
          prev_q[unlink_idx_q[i]] == unlink_idx_q[NumPorts-1-i];
      unlink_head[i] = unlink_first[i] ||
          (unlink_after_other[i] && head_q[unlink_table[i]] == unlink_idx_q[NumPorts-1-i]);
      unlink_left[i] = unlink_after_other[i] ? prev_q[unlink_idx_q[NumPorts-1-i]] :
          prev_q[unlink_idx_q[i]];
      unlink_right[i] = (unlink_valid_q[NumPorts-1-i] &&
          next_q[unlink_idx_q[i]] == unlink_idx_q[NumPorts-1-i]) ?
          next_q[unlink_idx_q[NumPorts-1-i]] : next_q[unlink_idx_q[i]];
    end
  end

  // head of the committing table after this cycle's unlinks
  always_comb begin
    commit_head = head_q[commit_table_q];
    for (int i = 0; i < NumPorts; i++) begin
      if (unlink_valid_q[i] && unlink_head[i] && unlink_table[i] == commit_table_q) begin
        commit_head = unlink_right[i];
      end
    end
  end

  assign watermark_to_new = commit_retag && commit_head == commit_tail_q;

  // A new head's version is read from the version store and lands a cycle
  // later. A retag of that same entry in this cycle writes the watermark
  // directly instead, because the store would return the old version.
  always_comb begin
    for (int i = 0; i < NumPorts; i++) begin
      refresh_valid[i] = unlink_valid_q[i] && unlink_head[i] &&
          !(commit_retag && unlink_right[i] == commit_tail_q);
    end
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_version
    mrb_ram_1r1w #(
        .Width($bits(version_t)),
        .Depth(NumEntries)
    ) u_version (
        .clk         (clk),
        .read_enable (refresh_valid[i]),
        .read_addr   (unlink_right[i]),
        .rdata       (refresh_version[i]),
        .write_enable(commit_fire),
        .write_addr  (commit_alloc ? alloc_idx : commit_tail_q),
        .wdata       (commit_next_version)
    );
  end

  always_comb begin
    advance = watermark_to_new;
    for (int i = 0; i < NumPorts; i++) begin
      if (refresh_valid_q[i] && refresh_version[i] != retired_q[refresh_table_q[i]]) begin
        advance = 1'b1;
      end
    end
  end

  // commit control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q   <= 1'b0;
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
    end else begin
      commit_pending_q <= commit_start;
      if (commit_start) begin
        commit_table_q  <= commit_table;
        commit_tail_q   <= current_q[commit_table];
        commit_staged_q <= staged_q[commit_table];
        bypass_valid_q  <= stage_valid && stage_table == commit_table;
        bypass_desc_q   <= stage_desc;
      end
      commit_ack_q <= commit_fire;
      if (commit_fire) begin
        commit_ack_table_q <= commit_table_q;
        commit_version_q   <= commit_next_version;
      end
      if (stage_valid) staged_q[stage_table] <= 1'b1;
      retire_event_q <= advance;
    end
  end

  // table state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NumTables; t++) begin
        active_q[t]  <= '0;
        version_q[t] <= '0;
        retired_q[t] <= '0;
        current_q[t] <= count_idx_t'(t);
        head_q[t]    <= count_idx_t'(t);
      end
    end else begin
      if (commit_fire) begin
        active_q[commit_table_q]  <= commit_desc;
        version_q[commit_table_q] <= commit_next_version;
      end
      if (commit_alloc) current_q[commit_table_q] <= alloc_idx;
      for (int i = 0; i < NumPorts; i++) begin
        if (unlink_valid_q[i] && unlink_head[i]) head_q[unlink_table[i]] <= unlink_right[i];
      end

      // the retag is newer than any refresh landing in the same cycle
      for (int i = 0; i < NumPorts; i++) begin
        if (refresh_valid_q[i]) retired_q[refresh_table_q[i]] <= refresh_version[i];
      end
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
      unlink_valid_q  <= '0;
      unlink_idx_q    <= '0;
      refresh_valid_q <= '0;
      refresh_table_q <= '0;
    end else begin
      for (int e = 0; e < NumEntries; e++) begin
        count_q[e] <= count_d[e];
      end

      for (int i = 0; i < NumPorts; i++) begin
        if (die[i]) free_q[count_release_idx[i]] <= 1'b1;
      end
      unlink_valid_q <= die;
      unlink_idx_q   <= count_release_idx;

      for (int i = 0; i < NumPorts; i++) begin
        if (unlink_valid_q[i]) begin
          if (!unlink_head[i]) next_q[unlink_left[i]] <= unlink_right[i];
          prev_q[unlink_right[i]] <= unlink_left[i];
        end
      end

      // a dead entry may be reused while its unlink is still in progress;
      // the unlink reads its old links and writes only its neighbours
      if (commit_alloc) begin
        free_q[alloc_idx]           <= 1'b0;
        owner_q[alloc_idx]          <= commit_table_q;
        prev_q[alloc_idx]           <= commit_tail_q;
        next_q[commit_tail_q]       <= alloc_idx;
        superseded_q[alloc_idx]     <= 1'b0;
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
    assert (NumPorts == 2)
    else $fatal(1, "mrb_tblver: two release ports expected");
    assert (NumEntries >= NumTables + NumPorts * Cfg.slots_per_pipe)
    else $fatal(1, "mrb_tblver: count pool smaller than tables plus slots");
  end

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
  mrb_tblver_pool_not_exhausted :
  assert property (@(posedge clk) disable iff (!rst_n) commit_alloc |-> alloc_found);
  mrb_tblver_table_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!stage_valid || 32'(stage_table) < NumTables) &&
      (!commit_valid || 32'(commit_table) < NumTables) && 32'(snap_table) < NumTables);

  for (genvar p = 0; p < NumPorts; p++) begin : g_release_check
    mrb_tblver_release_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_release_valid[p] |-> !free_q[count_release_idx[p]]);
    mrb_tblver_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_release_valid[p] |->
        count_q[count_release_idx[p]] >= BagCountWidth'(count_release_valid[0] &&
        count_release_idx[0] == count_release_idx[p]) + BagCountWidth'(count_release_valid[1] &&
        count_release_idx[1] == count_release_idx[p]));
    mrb_tblver_no_double_free :
    assert property (@(posedge clk) disable iff (!rst_n) die[p] |-> !free_q[count_release_idx[p]]);
  end

  mrb_tblver_take_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_take |-> !free_q[take_idx] && count_q[take_idx] != '1);
  mrb_tblver_alloc_empty :
  assert property (@(posedge clk) disable iff (!rst_n) commit_alloc |-> count_q[alloc_idx] == '0);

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

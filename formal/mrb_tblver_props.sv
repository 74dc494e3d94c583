module mrb_tblver_props
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter int unsigned ReleaseLanes = 2
) (
    input logic clk,
    input logic rst_n,
    input logic commit_ack,
    input table_t commit_ack_table,
    input version_t commit_version,
    input table_t info_table,
    input version_t info_retired,
    input table_t snap_table,
    input tbl_snapshot_t snap,
    input logic snap_take,
    input logic [ReleaseLanes-1:0] count_release_valid,
    input count_idx_t [ReleaseLanes-1:0] count_release_idx
);

  localparam int unsigned NumTables = Cfg.num_tables;
  localparam int unsigned NumEntries = Cfg.count_entries;
  localparam int unsigned BagCountWidth = 16;

  typedef logic [BagCountWidth-1:0] bag_total_t;

  // last acknowledged version of each table
  version_t acked_q[NumTables];
  version_t acked_version;

  // bags counted on each entry from the snapshot and release ports, with their version
  bag_total_t bags_q[NumEntries];
  table_t entry_table_q[NumEntries];
  version_t entry_version_q[NumEntries];
  bag_total_t [ReleaseLanes-1:0] bags_released;
  logic other_entry;
  logic retired_early;

  assign acked_version = commit_ack && commit_ack_table == snap_table ? commit_version :
      acked_q[snap_table];

  always_comb begin
    other_entry   = 1'b0;
    retired_early = 1'b0;
    for (int e = 0; e < NumEntries; e++) begin
      if (bags_q[e] != '0 && entry_table_q[e] == snap_table &&
          entry_version_q[e] == snap.version && count_idx_t'(e) != snap.count_idx) begin
        other_entry = 1'b1;
      end
      if (bags_q[e] != '0 && entry_table_q[e] == info_table &&
          32'(entry_version_q[e] - info_retired) >= 32'h8000_0000) begin
        retired_early = 1'b1;
      end
    end
    for (int lane = 0; lane < ReleaseLanes; lane++) begin
      bags_released[lane] = '0;
      for (int other = 0; other < ReleaseLanes; other++) begin
        bags_released[lane] = bags_released[lane] + bag_total_t'(count_release_valid[other] &&
            count_release_idx[other] == count_release_idx[lane]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NumTables; t++) acked_q[t] <= '0;
      for (int e = 0; e < NumEntries; e++) begin
        bags_q[e] <= '0;
        entry_table_q[e] <= '0;
        entry_version_q[e] <= '0;
      end
    end else begin
      if (commit_ack) acked_q[commit_ack_table] <= commit_version;
      for (int e = 0; e < NumEntries; e++) begin
        bag_total_t total;
        total = bags_q[e];
        if (snap_take && snap.count_idx == count_idx_t'(e)) total = total + 1'b1;
        for (int lane = 0; lane < ReleaseLanes; lane++) begin
          if (count_release_valid[lane] && count_release_idx[lane] == count_idx_t'(e)) begin
            total = total - 1'b1;
          end
        end
        bags_q[e] <= total;
      end
      if (snap_take) begin
        entry_table_q[snap.count_idx]   <= snap_table;
        entry_version_q[snap.count_idx] <= snap.version;
      end
    end
  end

  mrb_tblver_snap_acked :
  assert property (@(posedge clk) disable iff (!rst_n) snap_take |-> snap.version == acked_version);
  mrb_tblver_entry_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_take && bags_q[snap.count_idx] != '0 |->
      entry_table_q[snap.count_idx] == snap_table && entry_version_q[snap.count_idx] == snap.version);
  mrb_tblver_entry_of_version :
  assert property (@(posedge clk) disable iff (!rst_n) snap_take |-> !other_entry);
  mrb_tblver_retire_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !retired_early);

  for (genvar lane = 0; lane < ReleaseLanes; lane++) begin : g_release
    mrb_tblver_release_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_release_valid[lane] |-> bags_q[count_release_idx[lane]] >= bags_released[lane]);
  end

endmodule

module mrb_cache
  import mrb_pkg::*;
  import mrb_cache_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic [NumPorts-1:0] lookup_valid,
    input row_req_t [NumPorts-1:0] lookup,
    input logic [NumPorts-1:0] lookup_replay,
    output logic [NumPorts-1:0] lookup_ready,
    output logic [NumPorts-1:0] alloc_valid,
    output dedup_alloc_t [NumPorts-1:0] alloc,
    output logic [NumPorts-1:0] fill_done_valid,
    output fill_done_t [NumPorts-1:0] fill_done,
    output logic [NumPorts-1:0] miss_valid,
    output mem_req_t [NumPorts-1:0] miss,
    input logic [NumPorts-1:0] miss_ready,
    input logic [NumPorts-1:0] fill_valid,
    input fill_beat_t [NumPorts-1:0] fill,
    output logic [NumPorts-1:0] hit_valid,
    output pipe_beat_t [NumPorts-1:0] hit,
    input logic [NumPorts-1:0] hit_ready,
    input logic inval_valid,
    input row_inval_t inval,
    output logic inval_ready,
    output logic inval_done,
    output table_t [NumPorts-1:0] mark_table,
    input version_t [NumPorts-1:0] mark_version,
    output logic [NumPorts-1:0] hit_event,
    output logic [NumPorts-1:0] miss_event
);

  localparam int unsigned SetWidth = $clog2(Cfg.cache_sets);
  localparam int unsigned WayWidth = $clog2(Cfg.cache_ways);
  localparam int unsigned Ways = Cfg.cache_ways;
  localparam int unsigned Banks = Cfg.cache_banks;
  localparam int unsigned BankSetWidth = $clog2(Cfg.cache_sets / Cfg.cache_banks);
  localparam int unsigned Filters = Cfg.miss_filter;
  localparam int unsigned FilterWidth = $clog2(Filters);
  localparam int unsigned TableIndexWidth = $clog2(Cfg.num_tables);
  localparam int unsigned SweepWidth = TableIndexWidth - $clog2(NumPorts);

  // tag banks
  logic [TagClients-1:0] tag_valid;
  logic [TagClients-1:0][SetWidth-1:0] tag_set;
  logic [TagClients-1:0] tag_grant;
  line_tag_t [TagClients-1:0][Ways-1:0] tag_line;
  logic [TagClients-1:0][Ways-1:0] tag_line_valid;
  logic [Banks-1:0] drain_pending;
  logic [Banks-1:0] bank_free;
  logic [DrainPorts-1:0] drain_valid;
  logic [DrainPorts-1:0][SetWidth-1:0] drain_set;
  logic [DrainPorts-1:0][WayWidth-1:0] drain_way;
  line_tag_t [DrainPorts-1:0] drain_tag;
  logic [DrainPorts-1:0] drain_install;
  logic [Banks-1:0] inval_tag_valid;
  logic [Banks-1:0][BankSetWidth-1:0] inval_tag_addr;
  logic [Banks-1:0] inval_tag_grant;
  line_tag_t [Banks-1:0][Ways-1:0] inval_tag_line;
  logic [Banks-1:0][Ways-1:0] inval_tag_line_valid;
  logic [Banks-1:0] clear_valid;
  logic [Banks-1:0][BankSetWidth-1:0] clear_addr;
  logic [Banks-1:0][Ways-1:0] clear_ways;

  // line state
  logic [NumPorts-1:0][SetWidth-1:0] query_set;
  logic [NumPorts-1:0][Ways-1:0] query_busy;
  logic [NumPorts-1:0][DataGroups-1:0] query_owned;
  logic [NumPorts-1:0] note_valid;
  logic [NumPorts-1:0][SetWidth-1:0] note_set;
  logic [NumPorts-1:0][WayWidth-1:0] note_way;
  logic [NumPorts-1:0][RowSlots-1:0] pin_valid;
  logic [NumPorts-1:0][RowSlots-1:0][SetWidth-1:0] pin_base;
  line_mask_t [NumPorts-1:0][RowSlots-1:0] pin_lines;
  logic [NumPorts-1:0][RowSlots-1:0][MaxRowLines-1:0][WayWidth-1:0] pin_ways;
  logic [NumPorts-1:0] reserve_valid;
  logic [NumPorts-1:0][SetWidth-1:0] reserve_set;
  logic [NumPorts-1:0][WayWidth-1:0] reserve_way;
  line_idx_t [NumPorts-1:0] reserve_line;
  row_slot_t [NumPorts-1:0] reserve_slot;
  logic [NumPorts-1:0] reserve_grant;

  // decisions
  logic [NumPorts-1:0] decide_valid;
  row_key_t [NumPorts-1:0] decide_key;
  logic [NumPorts-1:0] record_hit;
  fill_idx_t [NumPorts-1:0] record_hit_idx;
  logic [NumPorts-1:0] record_avail;
  fill_idx_t [NumPorts-1:0] record_idx;
  logic [Cfg.dedup_entries-1:0] record_busy;
  logic [NumPorts-1:0] commit_valid;
  row_slot_t [NumPorts-1:0] commit_slot;
  line_count_t [NumPorts-1:0] commit_lines;
  logic [NumPorts-1:0] release_valid;
  row_slot_t [NumPorts-1:0] release_slot;

  // miss filter
  row_key_t [Filters-1:0] filter_key_q;
  logic [Filters-1:0] filter_valid_q;
  logic [FilterWidth-1:0] filter_ptr_q;
  logic [NumPorts-1:0] filter_insert;
  row_key_t [NumPorts-1:0] filter_insert_key;

  // retire watermarks, a copy refreshed by a sweep of the mark lanes
  version_t [Cfg.num_tables-1:0] watermark_q;
  logic [SweepWidth-1:0] sweep_q;

  // invalidation
  logic inval_active;
  table_t inval_table;
  row_t inval_row;
  logic mark_valid;
  line_count_t [NumPorts-1:0] alloc_lines;

  // data banks
  logic [NumPorts-1:0] write_valid;
  logic [NumPorts-1:0][SetWidth-1:0] write_set;
  logic [NumPorts-1:0][WayWidth-1:0] write_way;
  logic [NumPorts-1:0] write_half;
  data_t [NumPorts-1:0] write_data;
  logic [NumPorts-1:0] data_valid;
  logic [NumPorts-1:0][SetWidth-1:0] data_set;
  logic [NumPorts-1:0][WayWidth-1:0] data_way;
  logic [NumPorts-1:0] data_half;
  logic [NumPorts-1:0] data_grant;
  data_t [NumPorts-1:0] data_rdata;

  for (genvar p = 0; p < NumPorts; p++) begin : g_pipe
    mrb_cache_pipe #(
        .Cfg (Cfg),
        .Pipe(p)
    ) u_pipe (
        .clk               (clk),
        .rst_n             (rst_n),
        .lookup_valid      (lookup_valid[p]),
        .lookup            (lookup[p]),
        .lookup_replay     (lookup_replay[p]),
        .lookup_ready      (lookup_ready[p]),
        .filter_key        (filter_key_q),
        .filter_valid      (filter_valid_q),
        .filter_insert     (filter_insert[p]),
        .filter_insert_key (filter_insert_key[p]),
        .tag_valid         (tag_valid[p]),
        .tag_set           (tag_set[p]),
        .tag_grant         (tag_grant[p]),
        .tag_line          (tag_line[p]),
        .tag_line_valid    (tag_line_valid[p]),
        .watermark         (watermark_q),
        .query_set         (query_set[p]),
        .query_busy        (query_busy[p]),
        .query_owned       (query_owned[p]),
        .pin_valid         (pin_valid[p]),
        .pin_base          (pin_base[p]),
        .pin_lines         (pin_lines[p]),
        .pin_ways          (pin_ways[p]),
        .other_pin_valid   (pin_valid[1-p]),
        .other_pin_base    (pin_base[1-p]),
        .other_pin_lines   (pin_lines[1-p]),
        .other_pin_ways    (pin_ways[1-p]),
        .note_valid        (note_valid[p]),
        .note_set          (note_set[p]),
        .note_way          (note_way[p]),
        .other_note_valid  (note_valid[1-p]),
        .other_note_set    (note_set[1-p]),
        .other_note_way    (note_way[1-p]),
        .reserve_valid     (reserve_valid[p]),
        .reserve_set       (reserve_set[p]),
        .reserve_way       (reserve_way[p]),
        .reserve_line      (reserve_line[p]),
        .reserve_slot      (reserve_slot[p]),
        .reserve_grant     (reserve_grant[p]),
        .decide_valid      (decide_valid[p]),
        .decide_key        (decide_key[p]),
        .other_decide_valid(decide_valid[1-p]),
        .other_decide_key  (decide_key[1-p]),
        .record_hit        (record_hit[p]),
        .record_hit_idx    (record_hit_idx[p]),
        .record_avail      (record_avail[p]),
        .record_idx        (record_idx[p]),
        .record_busy       (record_busy),
        .commit_valid      (commit_valid[p]),
        .commit_slot       (commit_slot[p]),
        .commit_lines      (commit_lines[p]),
        .release_valid     (release_valid[p]),
        .release_slot      (release_slot[p]),
        .alloc_valid       (alloc_valid[p]),
        .alloc             (alloc[p]),
        .alloc_lines       (alloc_lines[p]),
        .inval_active      (inval_active),
        .inval_table       (inval_table),
        .inval_row         (inval_row),
        .miss_valid        (miss_valid[p]),
        .miss              (miss[p]),
        .miss_ready        (miss_ready[p]),
        .data_valid        (data_valid[p]),
        .data_set          (data_set[p]),
        .data_way          (data_way[p]),
        .data_half         (data_half[p]),
        .data_grant        (data_grant[p]),
        .data_rdata        (data_rdata[p]),
        .hit_valid         (hit_valid[p]),
        .hit               (hit[p]),
        .hit_ready         (hit_ready[p]),
        .hit_event         (hit_event[p]),
        .miss_event        (miss_event[p])
    );
  end

  mrb_cache_tags #(
      .Cfg(Cfg)
  ) u_tags (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_valid        (tag_valid),
      .rd_set          (tag_set),
      .rd_grant        (tag_grant),
      .rd_tag          (tag_line),
      .rd_line_valid   (tag_line_valid),
      .inval_valid     (inval_tag_valid),
      .inval_addr      (inval_tag_addr),
      .inval_grant     (inval_tag_grant),
      .inval_tag       (inval_tag_line),
      .inval_line_valid(inval_tag_line_valid),
      .block           (drain_pending),
      .bank_free       (bank_free),
      .wr_valid        (drain_valid),
      .wr_set          (drain_set),
      .wr_way          (drain_way),
      .wr_tag          (drain_tag),
      .wr_line_valid   (drain_install),
      .clr_valid       (clear_valid),
      .clr_addr        (clear_addr),
      .clr_ways        (clear_ways)
  );

  mrb_cache_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk            (clk),
      .rst_n          (rst_n),
      .query_set      (query_set),
      .query_busy     (query_busy),
      .query_owned    (query_owned),
      .reserve_valid  (reserve_valid),
      .reserve_set    (reserve_set),
      .reserve_way    (reserve_way),
      .reserve_line   (reserve_line),
      .reserve_slot   (reserve_slot),
      .reserve_grant  (reserve_grant),
      .decide_key     (decide_key),
      .record_hit     (record_hit),
      .record_hit_idx (record_hit_idx),
      .record_avail   (record_avail),
      .record_idx     (record_idx),
      .commit_valid   (commit_valid),
      .commit_slot    (commit_slot),
      .commit_lines   (commit_lines),
      .release_valid  (release_valid),
      .release_slot   (release_slot),
      .record_busy    (record_busy),
      .fill_valid     (fill_valid),
      .fill           (fill),
      .write_valid    (write_valid),
      .write_set      (write_set),
      .write_way      (write_way),
      .write_half     (write_half),
      .write_data     (write_data),
      .bank_free      (bank_free),
      .drain_pending  (drain_pending),
      .drain_valid    (drain_valid),
      .drain_set      (drain_set),
      .drain_way      (drain_way),
      .drain_tag      (drain_tag),
      .drain_install  (drain_install),
      .fill_done_valid(fill_done_valid),
      .fill_done      (fill_done),
      .mark_valid     (mark_valid),
      .mark_table     (inval_table),
      .mark_row       (inval_row)
  );

  mrb_cache_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(write_valid),
      .write_set  (write_set),
      .write_way  (write_way),
      .write_half (write_half),
      .write_data (write_data),
      .read_valid (data_valid),
      .read_set   (data_set),
      .read_way   (data_way),
      .read_half  (data_half),
      .read_grant (data_grant),
      .read_data  (data_rdata)
  );

  table_t [NumPorts-1:0] install_table;

  for (genvar p = 0; p < NumPorts; p++) begin : g_install
    assign install_table[p] = alloc[p].table_id;
  end

  mrb_cache_inval #(
      .Cfg(Cfg)
  ) u_inval (
      .clk           (clk),
      .rst_n         (rst_n),
      .inval_valid   (inval_valid),
      .inval         (inval),
      .inval_ready   (inval_ready),
      .inval_done    (inval_done),
      .active        (inval_active),
      .active_table  (inval_table),
      .active_row    (inval_row),
      .mark_valid    (mark_valid),
      .install_valid (alloc_valid),
      .install_table (install_table),
      .install_lines (alloc_lines),
      .tag_valid     (inval_tag_valid),
      .tag_addr      (inval_tag_addr),
      .tag_grant     (inval_tag_grant),
      .tag_line      (inval_tag_line),
      .tag_line_valid(inval_tag_line_valid),
      .clear_valid   (clear_valid),
      .clear_addr    (clear_addr),
      .clear_ways    (clear_ways)
  );

  // Each lane reads one table's watermark a cycle, so the copy trails the
  // tables by at most one sweep. It only steers victim choice, and a copy
  // that lags is never ahead of the true watermark.
  for (genvar p = 0; p < NumPorts; p++) begin : g_mark
    assign mark_table[p] = table_t'({sweep_q, $clog2(NumPorts)'(p)});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watermark_q <= '0;
      sweep_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) watermark_q[TableIndexWidth'(mark_table[p])] <= mark_version[p];
      sweep_q <= sweep_q + 1'b1;
    end
  end

  // miss filter, oldest entry replaced
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_key_q   <= '0;
      filter_valid_q <= '0;
      filter_ptr_q   <= '0;
    end else begin
      if (filter_insert[0]) begin
        filter_key_q[filter_ptr_q]   <= filter_insert_key[0];
        filter_valid_q[filter_ptr_q] <= 1'b1;
      end
      if (filter_insert[1] && !(filter_insert[0] && filter_insert_key[0] == filter_insert_key[1])) begin
        filter_key_q[filter_ptr_q+FilterWidth'(filter_insert[0])]   <= filter_insert_key[1];
        filter_valid_q[filter_ptr_q+FilterWidth'(filter_insert[0])] <= 1'b1;
      end
      filter_ptr_q <= filter_ptr_q + FilterWidth'(filter_insert[0]) + FilterWidth'(filter_insert[1]);
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NumPorts; p++) begin : g_check
    mrb_cache_hit_stable :
    assert property (@(posedge clk) disable iff (!rst_n) hit_valid[p] && !hit_ready[p] |=> hit_valid[p]);
    mrb_cache_miss_fill_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        miss_valid[p] && miss[p].fill |-> 32'(miss[p].fill_idx) < Cfg.dedup_entries);
    mrb_cache_fill_idx_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_valid[p] |-> 32'(fill[p].fill_idx) < Cfg.dedup_entries);
  end
  mrb_cache_inval_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) inval_valid && !inval_ready |=> inval_valid);
  mrb_cache_filter_size :
  assert property (@(posedge clk) Filters > 1 && (Filters & (Filters - 1)) == 0);
  mrb_cache_table_count :
  assert property (@(posedge clk)
      Cfg.num_tables > NumPorts && Cfg.num_tables <= MaxTables && (Cfg.num_tables & (Cfg.num_tables - 1)) == 0);
`endif

endmodule

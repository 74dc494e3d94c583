module mrb_cache_mshr
  import mrb_pkg::*;
  import mrb_cache_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    localparam int unsigned SetWidth = $clog2(Cfg.cache_sets),
    localparam int unsigned WayWidth = $clog2(Cfg.cache_ways)
) (
    input logic clk,
    input logic rst_n,

    // lookup stage queries
    input logic [NumPorts-1:0][SetWidth-1:0] query_set,
    output logic [NumPorts-1:0][Cfg.cache_ways-1:0] query_busy,
    output logic [NumPorts-1:0][DataGroups-1:0] query_owned,
    input logic [NumPorts-1:0] reserve_valid,
    input logic [NumPorts-1:0][SetWidth-1:0] reserve_set,
    input logic [NumPorts-1:0][WayWidth-1:0] reserve_way,
    input line_idx_t [NumPorts-1:0] reserve_line,
    input row_slot_t [NumPorts-1:0] reserve_slot,
    output logic [NumPorts-1:0] reserve_grant,

    // row decisions
    input row_key_t [NumPorts-1:0] decide_key,
    output logic [NumPorts-1:0] record_hit,
    output fill_idx_t [NumPorts-1:0] record_hit_idx,
    output logic [NumPorts-1:0] record_avail,
    output fill_idx_t [NumPorts-1:0] record_idx,
    input logic [NumPorts-1:0] commit_valid,
    input row_slot_t [NumPorts-1:0] commit_slot,
    input line_count_t [NumPorts-1:0] commit_lines,
    input logic [NumPorts-1:0] release_valid,
    input row_slot_t [NumPorts-1:0] release_slot,
    output logic [Cfg.dedup_entries-1:0] record_busy,

    // fill beats and data writes
    input logic [NumPorts-1:0] fill_valid,
    input fill_beat_t [NumPorts-1:0] fill,
    output logic [NumPorts-1:0] write_valid,
    output logic [NumPorts-1:0][SetWidth-1:0] write_set,
    output logic [NumPorts-1:0][WayWidth-1:0] write_way,
    output logic [NumPorts-1:0] write_half,
    output data_t [NumPorts-1:0] write_data,

    // tag writes
    input logic [Cfg.cache_banks-1:0] bank_free,
    output logic [Cfg.cache_banks-1:0] drain_pending,
    output logic [DrainPorts-1:0] drain_valid,
    output logic [DrainPorts-1:0][SetWidth-1:0] drain_set,
    output logic [DrainPorts-1:0][WayWidth-1:0] drain_way,
    output line_tag_t [DrainPorts-1:0] drain_tag,
    output logic [DrainPorts-1:0] drain_install,

    // completion and invalidation
    output logic [NumPorts-1:0] fill_done_valid,
    output fill_done_t [NumPorts-1:0] fill_done,
    input logic mark_valid,
    input table_t mark_table,
    input row_t mark_row
);

  localparam int unsigned Mshrs = Cfg.mshrs;
  localparam int unsigned MshrWidth = $clog2(Mshrs);
  localparam int unsigned Records = Cfg.dedup_entries;
  localparam int unsigned BankWidth = $clog2(Cfg.cache_banks);
  localparam int unsigned GroupWidth = $clog2(DataGroups);

  typedef enum logic [1:0] {
    MshrFree,
    MshrReserved,
    MshrFilling,
    MshrWriting
  } mshr_state_e;

  typedef enum logic [1:0] {
    RecordFree,
    RecordFilling,
    RecordWriting
  } record_state_e;

  typedef struct packed {
    mshr_state_e         state;
    logic [SetWidth-1:0] set;
    logic [WayWidth-1:0] way;
    line_idx_t           line;
    logic                pipe;
    row_slot_t           slot;
    fill_idx_t           record;
  } mshr_t;

  typedef struct packed {
    record_state_e state;
    row_key_t      key;
    logic          pipe;
    logic          dropped;
    logic          error;
    line_count_t   pending;
  } record_t;

  mshr_t [Mshrs-1:0] mshr_q;
  record_t [Records-1:0] record_q;

  logic reserve_clash;
  logic [Mshrs-1:0] mshr_free;
  logic [MshrWidth-1:0] free_low;
  logic [MshrWidth-1:0] free_high;
  logic free_any;
  logic [Records-1:0] record_free;
  fill_idx_t record_low;
  fill_idx_t record_high;
  logic record_any;

  logic [NumPorts-1:0] fill_hit;
  logic [NumPorts-1:0][SetWidth-1:0] fill_set;
  logic [NumPorts-1:0][WayWidth-1:0] fill_way;
  logic [NumPorts-1:0] last_q;
  logic [NumPorts-1:0] error_q;
  fill_idx_t [NumPorts-1:0] last_record_q;

  logic [Mshrs-1:0] drain_eligible;
  logic [DrainPorts-1:0][MshrWidth-1:0] drain_idx;
  logic [Cfg.cache_banks-1:0] drain_bank_pending;
  logic [Records-1:0][1:0] drained;
  logic [DrainPorts-1:0] settle_valid_q;
  logic [DrainPorts-1:0][SetWidth-1:0] settle_set_q;
  logic [DrainPorts-1:0][WayWidth-1:0] settle_way_q;
  logic complete_any;
  fill_idx_t complete_idx;

  // free entries, taken from opposite ends by the two pipes
  always_comb begin
    free_low  = '0;
    free_high = '0;
    free_any  = 1'b0;
    for (int m = 0; m < Mshrs; m++) mshr_free[m] = mshr_q[m].state == MshrFree;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (mshr_free[m]) begin
        free_low = MshrWidth'(m);
        free_any = 1'b1;
      end
    end
    for (int m = 0; m < Mshrs; m++) begin
      if (mshr_free[m]) free_high = MshrWidth'(m);
    end
    reserve_grant[0] = reserve_valid[0] && free_any;
    reserve_grant[1] = reserve_valid[1] && free_any && free_low != free_high && !reserve_clash;
  end

  // Two reservations in one cycle must not name one data RAM, so pipe 1
  // yields. The tag banks keep the two pipes on different banks in s2
  // today, which makes this a guard rather than a path in use.
  assign reserve_clash = reserve_valid[0] &&
      reserve_set[0][BankWidth-1:0] == reserve_set[1][BankWidth-1:0] &&
      group_of(reserve_way[0]) == group_of(reserve_way[1]);

  always_comb begin
    record_low  = '0;
    record_high = '0;
    record_any  = 1'b0;
    for (int r = 0; r < Records; r++) record_free[r] = record_q[r].state == RecordFree;
    for (int r = Records - 1; r >= 0; r--) begin
      if (record_free[r]) begin
        record_low = fill_idx_t'(r);
        record_any = 1'b1;
      end
    end
    for (int r = 0; r < Records; r++) begin
      if (record_free[r]) record_high = fill_idx_t'(r);
    end
    record_avail[0] = record_any;
    record_avail[1] = record_any && record_low != record_high;
    record_idx[0] = record_low;
    record_idx[1] = record_high;
    record_busy = ~record_free;
  end

  function automatic logic [GroupWidth-1:0] group_of(input logic [WayWidth-1:0] way);
    return GroupWidth'(way >> (WayWidth - GroupWidth));
  endfunction

  // Lookup queries. A data RAM holds one way group of one bank and takes one
  // write a cycle, so while the other port has a fill reserved or open into a
  // group of this bank, the group is owned and no victim is taken from it.
  // Fill beats of the two ports then never meet on one RAM.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      query_busy[p] = '0;
      query_owned[p] = '0;
      record_hit[p] = 1'b0;
      record_hit_idx[p] = '0;
      for (int m = 0; m < Mshrs; m++) begin
        if (mshr_q[m].state != MshrFree && mshr_q[m].set == query_set[p]) begin
          query_busy[p][mshr_q[m].way] = 1'b1;
        end
        if ((mshr_q[m].state == MshrReserved || mshr_q[m].state == MshrFilling) &&
            mshr_q[m].pipe != 1'(p) &&
            mshr_q[m].set[BankWidth-1:0] == query_set[p][BankWidth-1:0]) begin
          query_owned[p][group_of(mshr_q[m].way)] = 1'b1;
        end
      end
      for (int d = 0; d < DrainPorts; d++) begin
        if (settle_valid_q[d] && settle_set_q[d] == query_set[p]) query_busy[p][settle_way_q[d]] = 1'b1;
      end
      for (int r = Records - 1; r >= 0; r--) begin
        if (record_q[r].state != RecordFree && record_q[r].key == decide_key[p]) begin
          record_hit[p] = 1'b1;
          record_hit_idx[p] = fill_idx_t'(r);
        end
      end
    end
  end

  // fill beats find their line
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      fill_hit[p] = 1'b0;
      fill_set[p] = '0;
      fill_way[p] = '0;
      for (int m = 0; m < Mshrs; m++) begin
        if (mshr_q[m].state == MshrFilling && mshr_q[m].record == fill[p].fill_idx &&
            mshr_q[m].line == line_idx_t'(fill[p].beat >> 1)) begin
          fill_hit[p] = 1'b1;
          fill_set[p] = mshr_q[m].set;
          fill_way[p] = mshr_q[m].way;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= '0;
      write_set <= '0;
      write_way <= '0;
      write_half <= '0;
      last_q <= '0;
      error_q <= '0;
      last_record_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        write_valid[p] <= fill_valid[p] && fill_hit[p];
        write_set[p] <= fill_set[p];
        write_way[p] <= fill_way[p];
        write_half[p] <= fill[p].beat[0];
        last_q[p] <= fill_valid[p] && fill[p].last;
        error_q[p] <= fill_valid[p] && fill[p].error;
        last_record_q[p] <= fill[p].fill_idx;
      end
    end
  end

  // fill data are not reset
  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (fill_valid[p]) write_data[p] <= fill[p].data;
    end
  end

  // tag writes, at most one per bank and way each cycle
  always_comb begin
    drain_bank_pending = '0;
    for (int m = 0; m < Mshrs; m++) begin
      drain_eligible[m] = mshr_q[m].state == MshrWriting && bank_free[mshr_q[m].set[BankWidth-1:0]];
      if (mshr_q[m].state == MshrWriting) drain_bank_pending[mshr_q[m].set[BankWidth-1:0]] = 1'b1;
    end
    drain_idx   = '0;
    drain_valid = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (drain_eligible[m]) begin
        drain_idx[0]   = MshrWidth'(m);
        drain_valid[0] = 1'b1;
      end
    end
    for (int m = 0; m < Mshrs; m++) begin
      if (drain_eligible[m]) begin
        drain_idx[1]   = MshrWidth'(m);
        drain_valid[1] = 1'b1;
      end
    end
    if (drain_idx[1] == drain_idx[0] || (
            mshr_q[drain_idx[1]].set
        [BankWidth-1:0] == 
            mshr_q[drain_idx[0]].set
        [BankWidth-1:0] && mshr_q[drain_idx[1]].way == mshr_q[drain_idx[0]].way)) begin
      drain_valid[1] = 1'b0;
    end
    for (int d = 0; d < DrainPorts; d++) begin
      drain_set[d] = mshr_q[drain_idx[d]].set;
      drain_way[d] = mshr_q[drain_idx[d]].way;
      drain_tag[d].table_id = record_q[mshr_q[drain_idx[d]].record].key.table_id;
      drain_tag[d].version = record_q[mshr_q[drain_idx[d]].record].key.version;
      drain_tag[d].row = record_q[mshr_q[drain_idx[d]].record].key.row;
      drain_tag[d].line = mshr_q[drain_idx[d]].line;
      drain_install[d] = !record_q[mshr_q[drain_idx[d]].record].dropped &&
          !record_q[mshr_q[drain_idx[d]].record].error;
    end
  end

  assign drain_pending = drain_bank_pending;

  // A tag write reaches its RAM a cycle after the drain, so its way stays
  // busy for that cycle too. A lookup that read the old tag just before the
  // write then finds the way busy in its hit stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_valid_q <= '0;
      settle_set_q   <= '0;
      settle_way_q   <= '0;
    end else begin
      settle_valid_q <= drain_valid;
      settle_set_q   <= drain_set;
      settle_way_q   <= drain_way;
    end
  end

  always_comb begin
    for (int r = 0; r < Records; r++) begin
      drained[r] = '0;
      for (int d = 0; d < DrainPorts; d++) begin
        if (drain_valid[d] && mshr_q[drain_idx[d]].record == fill_idx_t'(r)) drained[r] += 2'd1;
      end
    end
  end

  // one completion a cycle, reported on the lane of the allocating pipe
  always_comb begin
    complete_any = 1'b0;
    complete_idx = '0;
    for (int r = Records - 1; r >= 0; r--) begin
      if (record_q[r].state == RecordWriting && record_q[r].pending == '0) begin
        complete_any = 1'b1;
        complete_idx = fill_idx_t'(r);
      end
    end
    fill_done_valid = '0;
    fill_done = '0;
    for (int p = 0; p < NumPorts; p++) begin
      fill_done[p].fill_idx  = complete_idx;
      fill_done[p].installed = !record_q[complete_idx].dropped && !record_q[complete_idx].error;
    end
    fill_done_valid[record_q[complete_idx].pipe] = complete_any;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_q <= '0;
    end else begin
      for (int m = 0; m < Mshrs; m++) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (mshr_q[m].state == MshrReserved && mshr_q[m].pipe == 1'(p)) begin
            if (commit_valid[p] && mshr_q[m].slot == commit_slot[p]) begin
              mshr_q[m].state  <= MshrFilling;
              mshr_q[m].record <= record_idx[p];
            end
            if (release_valid[p] && mshr_q[m].slot == release_slot[p]) begin
              mshr_q[m].state <= MshrFree;
            end
          end
          if (last_q[p] && mshr_q[m].state == MshrFilling && mshr_q[m].record == last_record_q[p]) begin
            mshr_q[m].state <= MshrWriting;
          end
        end
        for (int d = 0; d < DrainPorts; d++) begin
          if (drain_valid[d] && drain_idx[d] == MshrWidth'(m)) mshr_q[m].state <= MshrFree;
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (reserve_grant[p]) begin
          mshr_q[p==0?free_low : free_high] <= '{
              state: MshrReserved,
              set: reserve_set[p],
              way: reserve_way[p],
              line: reserve_line[p],
              pipe: 1'(p),
              slot: reserve_slot[p],
              record: '0
          };
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else begin
      for (int r = 0; r < Records; r++) begin
        record_q[r].pending <= record_q[r].pending - line_count_t'(drained[r]);
        for (int p = 0; p < NumPorts; p++) begin
          if (last_q[p] && record_q[r].state == RecordFilling && last_record_q[p] == fill_idx_t'(r)) begin
            record_q[r].state <= RecordWriting;
          end
          if (error_q[p] && record_q[r].state == RecordFilling && last_record_q[p] == fill_idx_t'(r)) begin
            record_q[r].error <= 1'b1;
          end
        end
        if (mark_valid && record_q[r].state != RecordFree && record_q[r].key.table_id == mark_table &&
            record_q[r].key.row == mark_row) begin
          record_q[r].dropped <= 1'b1;
        end
        if (complete_any && complete_idx == fill_idx_t'(r)) record_q[r].state <= RecordFree;
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (commit_valid[p]) begin
          record_q[record_idx[p]] <= '{
              state: RecordFilling,
              key: decide_key[p],
              pipe: 1'(p),
              dropped: 1'b0,
              error: 1'b0,
              pending: commit_lines[p]
          };
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NumPorts; p++) begin : g_check
    mrb_cache_mshr_commit_avail :
    assert property (@(posedge clk) disable iff (!rst_n) commit_valid[p] |-> record_avail[p]);
    mrb_cache_mshr_commit_lines :
    assert property (@(posedge clk) disable iff (!rst_n) commit_valid[p] |-> commit_lines[p] != '0);
    mrb_cache_mshr_fill_known :
    assert property (@(posedge clk) disable iff (!rst_n) fill_valid[p] |-> !$isunknown(
        fill[p].fill_idx
    ));
  end
  mrb_cache_mshr_one_ram_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid[0] && write_valid[1] |->
      write_set[0][BankWidth-1:0] != write_set[1][BankWidth-1:0] ||
      group_of(write_way[0]) != group_of(write_way[1]));
  mrb_cache_mshr_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fill_done_valid));
  mrb_cache_mshr_reserve_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_grant[0] && reserve_grant[1] |-> free_low != free_high);
  mrb_cache_mshr_commit_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid[0] && commit_valid[1] |-> record_idx[0] != record_idx[1]);
`endif

endmodule

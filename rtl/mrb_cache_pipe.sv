module mrb_cache_pipe
  import mrb_pkg::*;
  import mrb_cache_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter int unsigned Pipe = 0,
    localparam int unsigned SetWidth = $clog2(Cfg.cache_sets),
    localparam int unsigned WayWidth = $clog2(Cfg.cache_ways),
    localparam int unsigned TableIndexWidth = $clog2(Cfg.num_tables)
) (
    input logic clk,
    input logic rst_n,

    // requests from dedup
    input logic lookup_valid,
    input row_req_t lookup,
    input logic lookup_replay,
    output logic lookup_ready,

    // miss filter
    input row_key_t [Cfg.miss_filter-1:0] filter_key,
    input logic [Cfg.miss_filter-1:0] filter_valid,
    output logic filter_insert,
    output row_key_t filter_insert_key,

    // tag banks
    output logic tag_valid,
    output logic [SetWidth-1:0] tag_set,
    input logic tag_grant,
    input line_tag_t [Cfg.cache_ways-1:0] tag_line,
    input logic [Cfg.cache_ways-1:0] tag_line_valid,
    input version_t [Cfg.num_tables-1:0] watermark,

    // line state
    output logic [SetWidth-1:0] query_set,
    input logic [Cfg.cache_ways-1:0] query_busy,
    input logic [DataGroups-1:0] query_owned,
    output logic [RowSlots-1:0] pin_valid,
    output logic [RowSlots-1:0][SetWidth-1:0] pin_base,
    output line_mask_t [RowSlots-1:0] pin_lines,
    output logic [RowSlots-1:0][MaxRowLines-1:0][WayWidth-1:0] pin_ways,
    input logic [RowSlots-1:0] other_pin_valid,
    input logic [RowSlots-1:0][SetWidth-1:0] other_pin_base,
    input line_mask_t [RowSlots-1:0] other_pin_lines,
    input logic [RowSlots-1:0][MaxRowLines-1:0][WayWidth-1:0] other_pin_ways,
    output logic note_valid,
    output logic [SetWidth-1:0] note_set,
    output logic [WayWidth-1:0] note_way,
    input logic other_note_valid,
    input logic [SetWidth-1:0] other_note_set,
    input logic [WayWidth-1:0] other_note_way,
    output logic reserve_valid,
    output logic [SetWidth-1:0] reserve_set,
    output logic [WayWidth-1:0] reserve_way,
    output line_idx_t reserve_line,
    output row_slot_t reserve_slot,
    input logic reserve_grant,

    // row decisions
    output logic decide_valid,
    output row_key_t decide_key,
    input logic other_decide_valid,
    input row_key_t other_decide_key,
    input logic record_hit,
    input fill_idx_t record_hit_idx,
    input logic record_avail,
    input fill_idx_t record_idx,
    input logic [Cfg.dedup_entries-1:0] record_busy,
    output logic commit_valid,
    output row_slot_t commit_slot,
    output line_count_t commit_lines,
    output logic release_valid,
    output row_slot_t release_slot,
    output logic alloc_valid,
    output dedup_alloc_t alloc,
    output line_count_t alloc_lines,
    input logic inval_active,
    input table_t inval_table,
    input row_t inval_row,

    // memory and pool
    output logic miss_valid,
    output mem_req_t miss,
    input logic miss_ready,
    output logic data_valid,
    output logic [SetWidth-1:0] data_set,
    output logic [WayWidth-1:0] data_way,
    output logic data_half,
    input logic data_grant,
    input data_t data_rdata,
    output logic hit_valid,
    output pipe_beat_t hit,
    input logic hit_ready,
    output logic hit_event,
    output logic miss_event
);

  localparam int unsigned Ways = Cfg.cache_ways;
  localparam int unsigned GroupWays = Ways / DataGroups;
  localparam int unsigned Filters = Cfg.miss_filter;
  localparam int unsigned RecordWidth = $clog2(Cfg.dedup_entries);
  localparam int unsigned MergeWidth = $clog2(MergeEntries);
  localparam int unsigned MissCountWidth = $clog2(MissDepth + 1);

  typedef enum logic [1:0] {
    SlotFree,
    SlotLookup,
    SlotHit,
    SlotDone
  } slot_state_e;

  typedef struct packed {
    slot_state_e                          state;
    row_req_t                             req;
    logic                                 replay;
    logic                                 candidate;
    logic                                 no_alloc;
    logic                                 inval_seen;
    line_count_t                          lines;
    line_count_t                          reserved;
    logic [SetWidth-1:0]                  base;
    line_mask_t                           hits;
    logic [MaxRowLines-1:0][WayWidth-1:0] ways;
  } row_entry_t;

  typedef struct packed {
    logic      valid;
    logic      ready;
    fill_idx_t record;
    row_req_t  req;
  } merge_entry_t;

  row_entry_t [RowSlots-1:0] slot_q;
  row_slot_t tail_q;
  row_slot_t head_q;
  row_slot_t issue_q;
  row_slot_t read_q;
  line_idx_t issue_line_q;
  logic [RowSlotWidth:0] to_issue_q;
  logic [RowSlotWidth:0] to_read_q;
  logic [RowSlotWidth:0] undecided_q;
  merge_entry_t [MergeEntries-1:0] merge_q;

  // intake
  logic merge_ready_any;
  logic [MergeWidth-1:0] merge_pick;
  logic merge_free_any;
  logic [MergeWidth-1:0] merge_free_pick;
  logic intake_space;
  logic intake;
  row_req_t intake_req;
  logic intake_replay;
  logic intake_candidate;
  logic direct_ready;
  logic direct_take;
  mem_req_t direct_push;
  row_key_t intake_key;
  logic [MissCountWidth-1:0] miss_count;

  // tag pipeline
  logic s0_valid_q;
  row_slot_t s0_slot_q;
  line_idx_t s0_line_q;
  logic [SetWidth-1:0] s0_set_q;
  logic s1_valid_q;
  row_slot_t s1_slot_q;
  line_idx_t s1_line_q;
  logic [SetWidth-1:0] s1_set_q;
  line_tag_t s1_tag;
  logic [Ways-1:0] s1_match;
  logic [Ways-1:0] s1_usable;
  logic [Ways-1:0] s1_pinned;
  logic s2_valid_q;
  row_slot_t s2_slot_q;
  line_idx_t s2_line_q;
  logic [SetWidth-1:0] s2_set_q;
  logic [Ways-1:0] s2_match_q;
  logic [Ways-1:0] s2_usable_q;
  logic [Ways-1:0] s2_pinned_q;
  logic [Ways-1:0] s2_pinned;
  logic [Ways-1:0] s2_hits;
  logic s2_hit;
  logic [WayWidth-1:0] s2_hit_way;
  logic [Ways-1:0] s2_candidates;
  logic [Ways-1:0] s2_preferred;
  logic s2_victim_any;
  logic [WayWidth-1:0] s2_victim;
  logic s2_try_alloc;
  logic [WayWidth-1:0] victim_ptr_q;

  // decision
  logic s3_valid_q;
  row_slot_t s3_slot_q;
  row_key_t s3_key_q;
  // verilator lint_off UNUSEDSIGNAL
  // the decision reads only the request and the per-row flags of its slot
  row_entry_t decide_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic decide_inval;
  logic decide_all_hit;
  logic decide_hit;
  logic decide_merge;
  logic decide_alloc;
  logic decide_miss;
  mem_req_t miss_push;
  mem_req_t push_data;
  logic push_valid;

  // reader
  logic read_done;
  logic read_advance;

  function automatic line_mask_t lines_mask(input line_count_t lines);
    return line_mask_t'((17'd1 << lines) - 17'd1);
  endfunction

  function automatic logic [Ways-1:0] pinned_ways(
      input logic [SetWidth-1:0] set, input logic [RowSlots-1:0] valid,
      input logic [RowSlots-1:0][SetWidth-1:0] base, input line_mask_t [RowSlots-1:0] lines,
      input logic [RowSlots-1:0][MaxRowLines-1:0][WayWidth-1:0] ways);
    logic [Ways-1:0] pinned;
    logic [MaxSetWidth-1:0] offset;
    pinned = '0;
    for (int e = 0; e < RowSlots; e++) begin
      offset = MaxSetWidth'(set ^ base[e]);
      if (valid[e] && offset < MaxSetWidth'(MaxRowLines) && lines[e][offset[3:0]]) begin
        pinned[ways[e][offset[3:0]]] = 1'b1;
      end
    end
    return pinned;
  endfunction

  // merged requests replay ahead of new ones
  always_comb begin
    merge_ready_any = 1'b0;
    merge_pick = '0;
    merge_free_any = 1'b0;
    merge_free_pick = '0;
    for (int m = MergeEntries - 1; m >= 0; m--) begin
      if (merge_q[m].valid && merge_q[m].ready) begin
        merge_ready_any = 1'b1;
        merge_pick = MergeWidth'(m);
      end
      if (!merge_q[m].valid) begin
        merge_free_any  = 1'b1;
        merge_free_pick = MergeWidth'(m);
      end
    end
  end

  assign intake_space = slot_q[tail_q].state == SlotFree &&
      32'(undecided_q) + 32'(miss_count) < MissDepth;
  assign intake = intake_space && (merge_ready_any || (lookup_valid && !lookup.direct));

  // Direct rows go straight to the miss queue. They wait for a cycle without
  // a row decision, which owns the queue's push port, and take the same
  // credit as an undecided row.
  assign direct_ready = !merge_ready_any && !s3_valid_q &&
      32'(undecided_q) + 32'(miss_count) < MissDepth;
  assign direct_take = lookup_valid && lookup.direct && direct_ready;
  assign lookup_ready = lookup.direct ? direct_ready : intake_space && !merge_ready_any;
  assign intake_req = merge_ready_any ? merge_q[merge_pick].req : lookup;
  assign intake_replay = merge_ready_any || lookup_replay;

  always_comb begin
    intake_key = '{
        table_id: intake_req.table_id,
        version: intake_req.version,
        row: intake_req.row
    };
    intake_candidate = 1'b0;
    for (int f = 0; f < Filters; f++) begin
      if (filter_valid[f] && filter_key[f] == intake_key) intake_candidate = 1'b1;
    end
    intake_candidate = intake_candidate && !intake_replay;
  end

  // line issue
  assign tag_valid = to_issue_q != '0;
  assign tag_set   = slot_q[issue_q].base ^ SetWidth'(issue_line_q);

  // tag compare, lines of retired versions preferred as victims
  always_comb begin
    s1_tag = '{
        table_id: slot_q[s1_slot_q].req.table_id,
        version: slot_q[s1_slot_q].req.version,
        row: slot_q[s1_slot_q].req.row,
        line: s1_line_q
    };
    for (int w = 0; w < Ways; w++) begin
      s1_match[w] = tag_line_valid[w] && tag_line[w] == s1_tag;
      s1_usable[w] = !tag_line_valid[w] ||
          $signed(tag_line[w].version - watermark[TableIndexWidth'(tag_line[w].table_id)]) < 0;
    end
    s1_pinned = pinned_ways(s1_set_q, pin_valid, pin_base, pin_lines, pin_ways) |
        pinned_ways(s1_set_q, other_pin_valid, other_pin_base, other_pin_lines, other_pin_ways);
  end

  // line result, hit or victim
  assign query_set = s2_set_q;

  // Pins are matched in s1. A hit decided in s2 one cycle before, on either
  // pipe, is not in them yet and is added here.
  always_comb begin
    s2_pinned = s2_pinned_q;
    if (note_valid && note_set == s2_set_q) s2_pinned[note_way] = 1'b1;
    if (other_note_valid && other_note_set == s2_set_q) s2_pinned[other_note_way] = 1'b1;
    s2_hits = s2_match_q & ~query_busy;
    s2_hit = s2_hits != '0;
    s2_hit_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (s2_hits[w]) s2_hit_way = WayWidth'(w);
    end

    for (int w = 0; w < Ways; w++) begin
      s2_candidates[w] = !query_busy[w] && !s2_pinned[w] && !query_owned[w/GroupWays];
    end
    s2_preferred = s2_candidates & s2_usable_q;
    s2_victim_any = s2_candidates != '0;
    s2_victim = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (s2_candidates[(32'(victim_ptr_q)+w)%Ways]) begin
        s2_victim = WayWidth'((32'(victim_ptr_q) + w) % Ways);
      end
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (s2_preferred[w]) s2_victim = WayWidth'(w);
    end

    s2_try_alloc = s2_valid_q && !s2_hit && slot_q[s2_slot_q].candidate &&
        !slot_q[s2_slot_q].no_alloc && !slot_q[s2_slot_q].inval_seen;
  end

  assign reserve_valid = s2_try_alloc && s2_victim_any;
  assign reserve_set   = s2_set_q;
  assign reserve_way   = s2_victim;
  assign reserve_line  = s2_line_q;
  assign reserve_slot  = s2_slot_q;

  // pins held by rows in lookup or being read
  always_comb begin
    for (int e = 0; e < RowSlots; e++) begin
      pin_valid[e] = slot_q[e].state == SlotLookup || slot_q[e].state == SlotHit;
      pin_base[e]  = slot_q[e].base;
      pin_lines[e] = slot_q[e].hits;
      pin_ways[e]  = slot_q[e].ways;
    end
  end

  // row decision
  assign decide_entry = slot_q[s3_slot_q];
  assign decide_valid = s3_valid_q;
  assign decide_key = s3_key_q;
  assign decide_inval = decide_entry.inval_seen ||
      (inval_active && inval_table == decide_entry.req.table_id && inval_row == decide_entry.req.row);
  assign decide_all_hit = decide_entry.hits == lines_mask(decide_entry.lines);
  assign decide_hit = s3_valid_q && decide_all_hit && !decide_inval;
  assign decide_merge = s3_valid_q && !decide_hit && !decide_entry.replay && !decide_inval &&
      record_hit && merge_free_any;
  assign decide_alloc = s3_valid_q && !decide_hit && !decide_merge && !decide_entry.replay &&
      !decide_inval && decide_entry.candidate && !decide_entry.no_alloc && !record_hit &&
      record_avail && decide_entry.reserved != '0 &&
      !(Pipe == 1 && other_decide_valid && other_decide_key == decide_key);
  assign decide_miss = s3_valid_q && !decide_hit && !decide_merge;

  assign commit_valid = decide_alloc;
  assign commit_slot = s3_slot_q;
  assign commit_lines = decide_entry.reserved;
  assign release_valid = s3_valid_q && !decide_alloc;
  assign release_slot = s3_slot_q;
  assign alloc_valid = decide_alloc;
  assign alloc = '{
          fill_idx: record_idx,
          table_id: decide_key.table_id,
          version: decide_key.version,
          row: decide_key.row
      };
  assign alloc_lines = decide_entry.lines;
  assign filter_insert = decide_miss && !decide_alloc && !decide_entry.replay && !decide_entry.candidate;
  assign filter_insert_key = decide_key;

  always_comb begin
    miss_push.addr = decide_entry.req.addr;
    miss_push.fmt = decide_entry.req.fmt;
    miss_push.dim = decide_entry.req.dim;
    miss_push.beats = decide_entry.req.beats;
    miss_push.deliver = 1'b1;
    miss_push.slot = decide_entry.req.slot;
    miss_push.seq = decide_entry.req.seq;
    miss_push.weight = decide_entry.req.weight;
    miss_push.epoch = decide_entry.req.epoch;
    miss_push.reserved = decide_entry.req.reserved;
    miss_push.fill = decide_alloc;
    miss_push.fill_idx = decide_alloc ? record_idx : '0;

    direct_push.addr = lookup.addr;
    direct_push.fmt = lookup.fmt;
    direct_push.dim = lookup.dim;
    direct_push.beats = lookup.beats;
    direct_push.deliver = 1'b1;
    direct_push.slot = lookup.slot;
    direct_push.seq = lookup.seq;
    direct_push.weight = lookup.weight;
    direct_push.epoch = lookup.epoch;
    direct_push.reserved = lookup.reserved;
    direct_push.fill = 1'b0;
    direct_push.fill_idx = '0;
  end

  assign push_valid = decide_miss || direct_take;
  assign push_data  = decide_miss ? miss_push : direct_push;

  mrb_fifo #(
      .T             (mem_req_t),
      .Depth         (MissDepth),
      .PushNeverWaits(1'b1)
  ) u_miss (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (push_data),
      .push_valid(push_valid),
      .push_ready(),
      .pop_data  (miss),
      .pop_valid (miss_valid),
      .pop_ready (miss_ready),
      .count     (miss_count)
  );

  // row slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
      tail_q <= '0;
      head_q <= '0;
      issue_q <= '0;
      read_q <= '0;
      issue_line_q <= '0;
      to_issue_q <= '0;
      to_read_q <= '0;
      undecided_q <= '0;
      victim_ptr_q <= '0;
    end else begin
      if (intake) begin
        slot_q[tail_q] <= '{
            state: SlotLookup,
            req: intake_req,
            replay: intake_replay,
            candidate: intake_candidate,
            no_alloc: 1'b0,
            inval_seen: 1'b0,
            lines: line_count_t'(row_lines(intake_req.fmt, intake_req.dim)),
            reserved: '0,
            base: SetWidth'(base_set(intake_req.table_id, intake_req.row, SetWidth)),
            hits: '0,
            ways: '0
        };
        tail_q <= tail_q + 1'b1;
      end
      to_issue_q  <= to_issue_q + (RowSlotWidth + 1)'(intake) -
          (RowSlotWidth + 1)'(tag_valid && tag_grant &&
                              line_count_t'(issue_line_q) + 1'b1 == slot_q[issue_q].lines);
      undecided_q <= undecided_q + (RowSlotWidth + 1)'(intake) - (RowSlotWidth + 1)'(s3_valid_q);

      if (tag_valid && tag_grant) begin
        if (line_count_t'(issue_line_q) + 1'b1 == slot_q[issue_q].lines) begin
          issue_line_q <= '0;
          issue_q <= issue_q + 1'b1;
        end else begin
          issue_line_q <= issue_line_q + 1'b1;
        end
      end

      for (int e = 0; e < RowSlots; e++) begin
        if (inval_active && slot_q[e].state == SlotLookup && slot_q[e].req.table_id == inval_table &&
            slot_q[e].req.row == inval_row) begin
          slot_q[e].inval_seen <= 1'b1;
        end
      end

      if (s2_valid_q) begin
        if (s2_hit) begin
          slot_q[s2_slot_q].hits[s2_line_q] <= 1'b1;
          slot_q[s2_slot_q].ways[s2_line_q] <= s2_hit_way;
        end else if (reserve_grant) begin
          slot_q[s2_slot_q].reserved <= slot_q[s2_slot_q].reserved + 1'b1;
          victim_ptr_q <= victim_ptr_q + 1'b1;
        end else if (s2_try_alloc) begin
          slot_q[s2_slot_q].no_alloc <= 1'b1;
        end
      end

      if (s3_valid_q) begin
        slot_q[s3_slot_q].state <= decide_hit ? SlotHit : SlotDone;
        if (!decide_hit) slot_q[s3_slot_q].hits <= '0;
      end

      if (read_done) begin
        slot_q[read_q].state <= SlotDone;
        slot_q[read_q].hits  <= '0;
      end
      if (read_advance) read_q <= read_q + 1'b1;
      to_read_q <= to_read_q + (RowSlotWidth + 1)'(intake) - (RowSlotWidth + 1)'(read_advance);

      if (slot_q[head_q].state == SlotDone) begin
        slot_q[head_q].state <= SlotFree;
        head_q <= head_q + 1'b1;
      end
    end
  end

  // tag pipeline registers, the tag RAMs answer two cycles after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
      s0_slot_q <= '0;
      s0_line_q <= '0;
      s0_set_q <= '0;
      s1_valid_q <= 1'b0;
      s1_slot_q <= '0;
      s1_line_q <= '0;
      s1_set_q <= '0;
      s2_valid_q <= 1'b0;
      s2_slot_q <= '0;
      s2_line_q <= '0;
      s2_set_q <= '0;
      s2_match_q <= '0;
      s2_usable_q <= '0;
      s2_pinned_q <= '0;
      s3_valid_q <= 1'b0;
      s3_slot_q <= '0;
      s3_key_q <= '0;
      note_valid <= 1'b0;
      note_set <= '0;
      note_way <= '0;
      hit_event <= 1'b0;
      miss_event <= 1'b0;
    end else begin
      s0_valid_q <= tag_valid && tag_grant;
      s0_slot_q <= issue_q;
      s0_line_q <= issue_line_q;
      s0_set_q <= tag_set;
      s1_valid_q <= s0_valid_q;
      s1_slot_q <= s0_slot_q;
      s1_line_q <= s0_line_q;
      s1_set_q <= s0_set_q;
      s2_valid_q <= s1_valid_q;
      s2_slot_q <= s1_slot_q;
      s2_line_q <= s1_line_q;
      s2_set_q <= s1_set_q;
      s2_match_q <= s1_match;
      s2_usable_q <= s1_usable;
      s2_pinned_q <= s1_pinned;
      note_valid <= s2_valid_q && s2_hit;
      note_set <= s2_set_q;
      note_way <= s2_hit_way;
      s3_valid_q <= s2_valid_q && line_count_t'(s2_line_q) + 1'b1 == slot_q[s2_slot_q].lines;
      s3_slot_q <= s2_slot_q;
      s3_key_q <= '{
          table_id: slot_q[s2_slot_q].req.table_id,
          version: slot_q[s2_slot_q].req.version,
          row: slot_q[s2_slot_q].req.row
      };
      hit_event <= decide_hit;
      miss_event <= decide_miss;
    end
  end

  // merge store
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_q <= '0;
    end else begin
      for (int m = 0; m < MergeEntries; m++) begin
        if (merge_q[m].valid && !record_busy[RecordWidth'(merge_q[m].record)])
          merge_q[m].ready <= 1'b1;
      end
      if (intake && merge_ready_any) merge_q[merge_pick].valid <= 1'b0;
      if (decide_merge) begin
        merge_q[merge_free_pick] <= '{
            valid: 1'b1,
            ready: 1'b0,
            record: record_hit_idx,
            req: decide_entry.req
        };
      end
    end
  end

  // rows decided as misses are stepped over
  assign read_advance = to_read_q != '0 && (read_done || slot_q[read_q].state == SlotDone);

  mrb_cache_reader #(
      .Cfg(Cfg)
  ) u_reader (
      .clk       (clk),
      .rst_n     (rst_n),
      .row_valid (to_read_q != '0 && slot_q[read_q].state == SlotHit),
      .row       (slot_q[read_q].req),
      .row_base  (slot_q[read_q].base),
      .row_ways  (slot_q[read_q].ways),
      .row_done  (read_done),
      .read_valid(data_valid),
      .read_set  (data_set),
      .read_way  (data_way),
      .read_half (data_half),
      .read_grant(data_grant),
      .read_data (data_rdata),
      .hit_valid (hit_valid),
      .hit       (hit),
      .hit_ready (hit_ready)
  );

`ifndef SYNTHESIS
  mrb_cache_pipe_lookup_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup
  ));
  mrb_cache_pipe_miss_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_valid && !miss_ready |=> miss_valid && $stable(
      miss
  ));
  mrb_cache_pipe_victim_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_valid |-> !pinned_ways(
      s2_set_q, pin_valid, pin_base, pin_lines, pin_ways
  ) [reserve_way] && !pinned_ways(
      s2_set_q, other_pin_valid, other_pin_base, other_pin_lines, other_pin_ways
  ) [reserve_way]);
  mrb_cache_pipe_victim_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_valid |-> !query_owned[$clog2(
      DataGroups
  )'(reserve_way>>$clog2(
      GroupWays
  ))]);
  mrb_cache_pipe_direct_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n) direct_take |-> !intake && !decide_miss);
  mrb_cache_pipe_hit_unbusy :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid_q && s2_hit |-> !query_busy[s2_hit_way]);
  mrb_cache_pipe_decide_looked :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid_q |-> decide_entry.state == SlotLookup);
  mrb_cache_pipe_decide_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid_q |-> decide_key.table_id == decide_entry.req.table_id &&
      decide_key.version == decide_entry.req.version && decide_key.row == decide_entry.req.row);
  mrb_cache_pipe_alloc_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_alloc |-> 32'(decide_entry.reserved) + 32'($countones(
      decide_entry.hits
  )) == 32'(decide_entry.lines));
`endif

endmodule

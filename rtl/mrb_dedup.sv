module mrb_dedup
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic [NumPorts-1:0] req_valid,
    input row_req_t [NumPorts-1:0] req,
    output logic [NumPorts-1:0] req_ready,
    output logic [NumPorts-1:0] lookup_valid,
    output row_req_t [NumPorts-1:0] lookup,
    output logic [NumPorts-1:0] lookup_replay,
    input logic [NumPorts-1:0] lookup_ready,
    input logic [NumPorts-1:0] alloc_valid,
    input dedup_alloc_t [NumPorts-1:0] alloc,
    input logic [NumPorts-1:0] fill_done_valid,
    input fill_done_t [NumPorts-1:0] fill_done,
    output logic [NumPorts-1:0] merge_event
);

  // Each pipe keeps its own follower store, so followers parked behind a
  // stalled pool never take space from the other pipe.
  localparam int unsigned Entries = Cfg.dedup_entries;
  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned Followers = 64;
  localparam int unsigned FollowerWidth = $clog2(Followers);

  typedef logic [FollowerWidth-1:0] follower_t;

  typedef struct packed {
    table_t   table_id;
    version_t version;
    row_t     row;
  } key_t;

  typedef struct packed {
    logic      present;
    follower_t head;
    follower_t tail;
  } list_t;

  typedef struct packed {
    logic valid;
    key_t key;
    list_t [NumPorts-1:0] list;
  } window_t;

  window_t [Entries-1:0] window_q;
  logic [Entries-1:0] done_now;

  // per pipe
  logic [NumPorts-1:0] skid_valid_q;
  row_req_t [NumPorts-1:0] skid_q;
  logic [NumPorts-1:0] pre_load;
  logic [NumPorts-1:0] pre_valid_q;
  row_req_t [NumPorts-1:0] pre_q;
  key_t [NumPorts-1:0] pre_key;
  logic [NumPorts-1:0][Entries-1:0] pre_match;
  logic [NumPorts-1:0] pre_move;
  logic [NumPorts-1:0] in_valid_q;
  row_req_t [NumPorts-1:0] in_q;
  key_t [NumPorts-1:0] in_key;
  logic [NumPorts-1:0][Entries-1:0] in_match_q;
  logic [NumPorts-1:0][Entries-1:0] in_match_next;
  logic [NumPorts-1:0][Entries-1:0] in_live;
  logic [NumPorts-1:0] match_any;
  fill_idx_t [NumPorts-1:0] match_idx;
  logic [NumPorts-1:0] in_follow;
  logic [NumPorts-1:0] in_pass;
  logic [NumPorts-1:0][Followers-1:0] free_q;
  logic [NumPorts-1:0] free_any;
  follower_t [NumPorts-1:0] free_pick;
  logic [NumPorts-1:0][Followers-1:0][FollowerWidth-1:0] next_q;
  logic [NumPorts-1:0] chain_valid_q;
  follower_t [NumPorts-1:0] chain_head_q;
  follower_t [NumPorts-1:0] chain_tail_q;
  logic [NumPorts-1:0] replay_read;
  logic [NumPorts-1:0] replay_valid_q;
  logic [NumPorts-1:0] out_load;
  logic [NumPorts-1:0] out_valid_q;
  row_req_t [NumPorts-1:0] out_q;
  logic [NumPorts-1:0] out_replay_q;
  row_req_t [NumPorts-1:0] ram_rdata;
  logic [NumPorts-1:0] join_valid;
  follower_t [NumPorts-1:0] join_head;
  follower_t [NumPorts-1:0] join_tail;
  logic [NumPorts-1:0] join_link;
  follower_t [NumPorts-1:0] join_link_from;
  follower_t [NumPorts-1:0] join_link_to;
  logic [NumPorts-1:0] chain_last;


  always_comb begin
    done_now = '0;
    for (int l = 0; l < NumPorts; l++) begin
      if (fill_done_valid[l]) done_now[EntryWidth'(fill_done[l].fill_idx)] = 1'b1;
    end
  end

  function automatic key_t key_of(input table_t table_id, input version_t version, input row_t row);
    return '{table_id: table_id, version: version, row: row};
  endfunction

  function automatic logic [Entries-1:0] alloc_match(input logic [Entries-1:0] match,
                                                     input key_t key, input logic direct);
    logic [Entries-1:0] result;
    result = match;
    for (int l = 0; l < NumPorts; l++) begin
      if (alloc_valid[l]) begin
        result[EntryWidth'(alloc[l].fill_idx)] = !direct &&
            key_of(alloc[l].table_id, alloc[l].version, alloc[l].row) == key;
      end
    end
    return result;
  endfunction

  // The key compare runs a stage ahead of the decision, so the decision sees
  // only a registered match vector. Entries allocated while a request waits
  // are compared as they arrive, and ended entries drop out through valid.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      pre_key[p] = key_of(pre_q[p].table_id, pre_q[p].version, pre_q[p].row);
      in_key[p]  = key_of(in_q[p].table_id, in_q[p].version, in_q[p].row);
      for (int e = 0; e < Entries; e++) begin
        pre_match[p][e] = !pre_q[p].direct && window_q[e].key == pre_key[p];
      end
      pre_match[p] = alloc_match(pre_match[p], pre_key[p], pre_q[p].direct);
      in_match_next[p] = alloc_match(in_match_q[p], in_key[p], in_q[p].direct);
    end
  end

  // window match, entries ending this cycle excluded
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      match_idx[p] = '0;
      for (int e = Entries - 1; e >= 0; e--) begin
        in_live[p][e] = in_match_q[p][e] && window_q[e].valid && !done_now[e];
        if (in_live[p][e]) match_idx[p] = fill_idx_t'(e);
      end
      match_any[p] = in_live[p] != '0;
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      free_any[p]  = free_q[p] != '0;
      free_pick[p] = '0;
      for (int f = Followers - 1; f >= 0; f--) begin
        if (free_q[p][f]) free_pick[p] = follower_t'(f);
      end
    end
  end

  // replays take the store port and the output ahead of new requests
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      out_load[p] = !out_valid_q[p] || lookup_ready[p];
      replay_read[p] = chain_valid_q[p] && (!replay_valid_q[p] || out_load[p]);
      in_follow[p] = in_valid_q[p] && match_any[p] && free_any[p] && !replay_read[p];
      in_pass[p] = in_valid_q[p] && !match_any[p] && out_load[p] && !replay_valid_q[p];
      pre_move[p] = !in_valid_q[p] || in_follow[p] || in_pass[p];
      pre_load[p] = !pre_valid_q[p] || pre_move[p];
      req_ready[p] = !skid_valid_q[p];
      lookup_valid[p] = out_valid_q[p];
      lookup[p] = out_q[p];
      lookup_replay[p] = out_replay_q[p];
    end
  end

  // lists released by fill_done, joined into one piece per pipe
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      list_t first;
      list_t second;
      first = fill_done_valid[0] ? window_q[fill_done[0].fill_idx].list[p] : '0;
      second = fill_done_valid[1] ? window_q[fill_done[1].fill_idx].list[p] : '0;
      join_valid[p] = first.present || second.present;
      join_head[p] = first.present ? first.head : second.head;
      join_tail[p] = second.present ? second.tail : first.tail;
      join_link[p] = first.present && second.present;
      join_link_from[p] = first.tail;
      join_link_to[p] = second.head;
      chain_last[p] = replay_read[p] && chain_head_q[p] == chain_tail_q[p];
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_store
    mrb_ram_sp #(
        .Width($bits(row_req_t)),
        .Depth(Followers)
    ) u_store (
        .clk   (clk),
        .enable(replay_read[p] || in_follow[p]),
        .write (in_follow[p]),
        .addr  (in_follow[p] ? free_pick[p] : chain_head_q[p]),
        .wdata (in_q[p]),
        .rdata (ram_rdata[p])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= '0;
      skid_q <= '0;
      pre_valid_q <= '0;
      pre_q <= '0;
      in_valid_q <= '0;
      in_q <= '0;
      in_match_q <= '0;
      out_valid_q <= '0;
      out_q <= '0;
      out_replay_q <= '0;
      replay_valid_q <= '0;
      free_q <= '1;
      next_q <= '0;
      chain_valid_q <= '0;
      chain_head_q <= '0;
      chain_tail_q <= '0;
      merge_event <= '0;
    end else begin
      // registered, so the match path ends here and not in the event counter's adder
      merge_event <= in_follow;
      for (int p = 0; p < NumPorts; p++) begin
        // A request that finds the first stage full waits in the skid entry,
        // so req_ready comes from a flop and not from the match decision.
        if (skid_valid_q[p]) begin
          if (pre_load[p]) skid_valid_q[p] <= 1'b0;
        end else if (req_valid[p] && !pre_load[p]) begin
          skid_valid_q[p] <= 1'b1;
          skid_q[p] <= req[p];
        end

        if (pre_load[p]) begin
          pre_valid_q[p] <= skid_valid_q[p] || req_valid[p];
          if (skid_valid_q[p]) pre_q[p] <= skid_q[p];
          else if (req_valid[p]) pre_q[p] <= req[p];
        end
        if (pre_move[p]) begin
          in_valid_q[p] <= pre_valid_q[p];
          if (pre_valid_q[p]) begin
            in_q[p] <= pre_q[p];
            in_match_q[p] <= pre_match[p];
          end
        end else begin
          in_match_q[p] <= in_match_next[p];
        end

        if (out_load[p]) begin
          out_valid_q[p] <= replay_valid_q[p] || in_pass[p];
          if (replay_valid_q[p]) begin
            out_q[p] <= ram_rdata[p];
            out_replay_q[p] <= 1'b1;
          end else if (in_pass[p]) begin
            out_q[p] <= in_q[p];
            out_replay_q[p] <= 1'b0;
          end
        end
        if (replay_read[p]) replay_valid_q[p] <= 1'b1;
        else if (out_load[p]) replay_valid_q[p] <= 1'b0;

        if (in_follow[p]) begin
          free_q[p][free_pick[p]] <= 1'b0;
          if (window_q[match_idx[p]].list[p].present) begin
            next_q[p][window_q[match_idx[p]].list[p].tail] <= free_pick[p];
          end
        end
        if (replay_read[p]) begin
          free_q[p][chain_head_q[p]] <= 1'b1;
          chain_head_q[p] <= next_q[p][chain_head_q[p]];
        end

        if (join_link[p]) next_q[p][join_link_from[p]] <= join_link_to[p];
        if (chain_last[p] || !chain_valid_q[p]) begin
          chain_valid_q[p] <= join_valid[p];
          if (join_valid[p]) begin
            chain_head_q[p] <= join_head[p];
            chain_tail_q[p] <= join_tail[p];
          end
        end else if (join_valid[p]) begin
          next_q[p][chain_tail_q[p]] <= join_head[p];
          chain_tail_q[p] <= join_tail[p];
        end
      end
    end
  end

  // window entries follow the cache's fill records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (in_follow[p]) begin
          window_q[match_idx[p]].list[p].present <= 1'b1;
          window_q[match_idx[p]].list[p].tail <= free_pick[p];
          if (!window_q[match_idx[p]].list[p].present) begin
            window_q[match_idx[p]].list[p].head <= free_pick[p];
          end
        end
      end
      for (int l = 0; l < NumPorts; l++) begin
        if (fill_done_valid[l]) window_q[fill_done[l].fill_idx].valid <= 1'b0;
        if (alloc_valid[l]) begin
          window_q[alloc[l].fill_idx] <= '{
              valid: 1'b1,
              key: '{table_id: alloc[l].table_id, version: alloc[l].version, row: alloc[l].row},
              list: '0
          };
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NumPorts; p++) begin : g_check
    mrb_dedup_lookup_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid[p] && !lookup_ready[p] |=> lookup_valid[p] && $stable(
        lookup[p]
    ) && $stable(
        lookup_replay[p]
    ));
    mrb_dedup_req_known :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[p] |-> !$isunknown(req[p]));
    mrb_dedup_alloc_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid[p] |-> 32'(alloc[p].fill_idx) < Entries && !window_q[alloc[p].fill_idx].valid);
    mrb_dedup_done_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_done_valid[p] |-> window_q[fill_done[p].fill_idx].valid);
    mrb_dedup_one_path :
    assert property (@(posedge clk) disable iff (!rst_n) !(in_follow[p] && in_pass[p]));
    mrb_dedup_direct_passes :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid_q[p] && in_q[p].direct |-> !match_any[p]);
    mrb_dedup_skid_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        skid_valid_q[p] && !pre_load[p] |=> skid_valid_q[p] && $stable(
        skid_q[p]
    ));
    mrb_dedup_skid_behind :
    assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q[p] |-> pre_valid_q[p]);
    mrb_dedup_pre_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        pre_valid_q[p] && !pre_move[p] |=> pre_valid_q[p] && $stable(
        pre_q[p]
    ));
    for (genvar e = 0; e < Entries; e++) begin : g_entry
      mrb_dedup_match_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_valid_q[p] && window_q[e].valid |->
          in_match_q[p][e] == (!in_q[p].direct && window_q[e].key == in_key[p]));
    end
  end
  mrb_dedup_done_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_done_valid[0] && fill_done_valid[1] |-> fill_done[0].fill_idx != fill_done[1].fill_idx);
  mrb_dedup_alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid[0] && alloc_valid[1] |-> alloc[0].fill_idx != alloc[1].fill_idx);
`endif

endmodule

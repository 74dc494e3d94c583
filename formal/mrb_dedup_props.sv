module mrb_dedup_props
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic [NumPorts-1:0] req_valid,
    input row_req_t [NumPorts-1:0] req,
    input logic [NumPorts-1:0] req_ready,
    input logic [NumPorts-1:0] lookup_valid,
    input row_req_t [NumPorts-1:0] lookup,
    input logic [NumPorts-1:0] lookup_replay,
    input logic [NumPorts-1:0] lookup_ready,
    input logic [NumPorts-1:0] alloc_valid,
    input dedup_alloc_t [NumPorts-1:0] alloc,
    input logic [NumPorts-1:0] fill_done_valid,
    input fill_done_t [NumPorts-1:0] fill_done
);

  localparam int unsigned Entries = Cfg.dedup_entries;
  localparam int unsigned CountWidth = 12;
  localparam int unsigned LeaveSlack = 6;

  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    table_t   table_id;
    version_t version;
    row_t     row;
  } key_t;

  // window entries as the fill records show them
  logic [Entries-1:0] entry_live_q;
  key_t [Entries-1:0] entry_key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_live_q <= '0;
      entry_key_q  <= '0;
    end else begin
      for (int l = 0; l < NumPorts; l++) begin
        if (fill_done_valid[l]) entry_live_q[fill_done[l].fill_idx] <= 1'b0;
        if (alloc_valid[l]) begin
          entry_live_q[alloc[l].fill_idx] <= 1'b1;
          entry_key_q[alloc[l].fill_idx] <= '{
              table_id: alloc[l].table_id,
              version: alloc[l].version,
              row: alloc[l].row
          };
        end
      end
    end
  end

  // One request per pipe is followed at a time, the next one accepted after the last has left.
  // A slot and sequence number name one row of a bag in flight on its pipe.
  for (genvar p = 0; p < NumPorts; p++) begin : g_pipe
    logic accept;
    logic depart;
    logic token_depart;
    logic token_inside_q;
    row_req_t token_q;
    key_t token_key;
    logic leader_live;
    logic leader_done;
    logic leader_done_q;
    count_t held_q;
    count_t budget_q;
    logic left_valid_q;
    slot_t left_slot_q;
    seq_t left_seq_q;

    assign accept = req_valid[p] && req_ready[p];
    assign depart = lookup_valid[p] && lookup_ready[p];
    assign token_depart = depart && token_inside_q && lookup[p].slot == token_q.slot &&
        lookup[p].seq == token_q.seq;
    assign token_key = '{table_id: token_q.table_id, version: token_q.version, row: token_q.row};

    always_comb begin
      leader_live = 1'b0;
      leader_done = 1'b0;
      for (int e = 0; e < Entries; e++) begin
        if (entry_live_q[e] && entry_key_q[e] == token_key && !token_q.direct) leader_live = 1'b1;
      end
      for (int l = 0; l < NumPorts; l++) begin
        if (fill_done_valid[l] && entry_live_q[fill_done[l].fill_idx] &&
            entry_key_q[fill_done[l].fill_idx] == token_key && !token_q.direct) begin
          leader_done = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        token_inside_q <= 1'b0;
        token_q <= '0;
        leader_done_q <= 1'b0;
        held_q <= '0;
        budget_q <= '0;
        left_valid_q <= 1'b0;
        left_slot_q <= '0;
        left_seq_q <= '0;
      end else begin
        if (token_depart) begin
          token_inside_q <= 1'b0;
        end else if (!token_inside_q && accept) begin
          token_inside_q <= 1'b1;
          token_q <= req[p];
          leader_done_q <= 1'b0;
        end
        if (token_inside_q && leader_done) leader_done_q <= 1'b1;

        // the last token to leave stays on record until its identity is used again
        if (token_depart) begin
          left_valid_q <= 1'b1;
          left_slot_q  <= token_q.slot;
          left_seq_q   <= token_q.seq;
        end else if (accept && req[p].slot == left_slot_q && req[p].seq == left_seq_q) begin
          left_valid_q <= 1'b0;
        end
        held_q <= held_q + count_t'(accept) - count_t'(depart);
        if (!token_inside_q || leader_live) begin
          budget_q <= held_q + count_t'(LeaveSlack);
        end else if (lookup_ready[p] && budget_q != '0) begin
          budget_q <= budget_q - 1'b1;
        end
      end
    end

    mrb_dedup_leave_intact :
    assert property (@(posedge clk) disable iff (!rst_n) token_depart |-> lookup[p] == token_q);
    mrb_dedup_follower_served :
    assert property (@(posedge clk) disable iff (!rst_n)
        token_depart && lookup_replay[p] |-> leader_done_q);
    mrb_dedup_leave_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        depart && left_valid_q |-> lookup[p].slot != left_slot_q || lookup[p].seq != left_seq_q);
    mrb_dedup_leave_bound :
    assert property (@(posedge clk) disable iff (!rst_n) token_inside_q |-> budget_q != '0);
    mrb_dedup_no_phantom :
    assert property (@(posedge clk) disable iff (!rst_n) depart |-> held_q != '0);
  end

endmodule

module mrb_dedup_formal
  import mrb_pkg::*;
(
    input logic clk,
    input logic [NumPorts-1:0] req_valid,
    input row_req_t [NumPorts-1:0] req,
    input logic [NumPorts-1:0] lookup_ready,
    input logic [NumPorts-1:0] alloc_valid,
    input dedup_alloc_t [NumPorts-1:0] alloc,
    input logic [NumPorts-1:0] fill_done_valid,
    input fill_done_t [NumPorts-1:0] fill_done,
    input logic token_pipe_in,
    input slot_t token_slot_in,
    input seq_t token_seq_in
);

  // two window entries, keys of two tables, versions and rows
  function automatic mrb_cfg_t formal_cfg();
    mrb_cfg_t cfg;
    cfg = MrbDefaultCfg;
    cfg.dedup_entries = 2;
    return cfg;
  endfunction

  localparam mrb_cfg_t Cfg = formal_cfg();
  localparam int unsigned Entries = Cfg.dedup_entries;
  localparam int unsigned CountWidth = 6;
  localparam int unsigned LeaveSlack = 6;

  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    table_t   table_id;
    version_t version;
    row_t     row;
  } key_t;

  logic rst_n;
  logic reset_done_q = 1'b0;

  logic [NumPorts-1:0] req_ready;
  logic [NumPorts-1:0] lookup_valid;
  row_req_t [NumPorts-1:0] lookup;
  logic [NumPorts-1:0] lookup_replay;
  logic [NumPorts-1:0] merge_event;

  // the tracked request: its pipe and identity are chosen in the reset cycle
  logic token_pipe_q;
  slot_t token_slot_q;
  seq_t token_seq_q;
  logic [NumPorts-1:0] accept;
  logic [NumPorts-1:0] depart;
  logic [NumPorts-1:0] token_accept;
  logic [NumPorts-1:0] token_depart;
  logic token_inside_q;
  logic token_left_q;
  row_req_t token_q;
  key_t token_key;

  // window entries as the fill records at the ports show them
  logic [Entries-1:0] entry_live_q;
  key_t [Entries-1:0] entry_key_q;
  logic leader_live;
  logic leader_done;
  logic leader_done_q;

  // requests held by the token's pipe, and the cycles left to the token
  count_t held_q;
  count_t budget_q;

  // reset in the first cycle only
  always_ff @(posedge clk) reset_done_q <= 1'b1;
  assign rst_n = reset_done_q;

  mrb_dedup #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req            (req),
      .req_ready      (req_ready),
      .lookup_valid   (lookup_valid),
      .lookup         (lookup),
      .lookup_replay  (lookup_replay),
      .lookup_ready   (lookup_ready),
      .alloc_valid    (alloc_valid),
      .alloc          (alloc),
      .fill_done_valid(fill_done_valid),
      .fill_done      (fill_done),
      .merge_event    (merge_event)
  );

  function automatic logic small_key(input table_t table_id, input version_t version,
                                     input row_t row);
    return table_id < table_t'(2) && version < version_t'(2) && row < row_t'(2);
  endfunction

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      accept[p] = req_valid[p] && req_ready[p];
      depart[p] = lookup_valid[p] && lookup_ready[p];
      token_accept[p] = accept[p] && req[p].slot == token_slot_q && req[p].seq == token_seq_q;
      token_depart[p] = depart[p] && lookup[p].slot == token_slot_q && lookup[p].seq == token_seq_q;
    end
    token_key   = '{table_id: token_q.table_id, version: token_q.version, row: token_q.row};
    leader_live = 1'b0;
    leader_done = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (entry_live_q[e] && entry_key_q[e] == token_key && !token_q.direct) leader_live = 1'b1;
    end
    for (int l = 0; l < NumPorts; l++) begin
      if (fill_done_valid[l] && entry_live_q[fill_done[l].fill_idx[0]] &&
          entry_key_q[fill_done[l].fill_idx[0]] == token_key && !token_q.direct) begin
        leader_done = 1'b1;
      end
    end
  end

  // Requests carry small keys and no payload beyond the key and identity. The token's identity is
  // carried by one accepted request only, on the token's pipe. The cache allocates only free
  // entries and ends only live ones, on distinct entries per cycle.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      if (req_valid[p]) begin
        assume (small_key(req[p].table_id, req[p].version, req[p].row));
        assume (req[p].slot < slot_t'(2) && req[p].seq < seq_t'(4));
        assume (req[p].addr == '0 && req[p].weight == '0 && req[p].dim == '0);
        assume (req[p].fmt == row_fmt_e'(0) && req[p].beats == '0);
        assume (!req[p].reserved && !req[p].epoch);
      end
      if (token_accept[p]) assume (!token_left_q && !token_inside_q && token_pipe_q == p[0]);
      if (alloc_valid[p]) begin
        assume (32'(alloc[p].fill_idx) < Entries && !entry_live_q[alloc[p].fill_idx[0]]);
        assume (small_key(alloc[p].table_id, alloc[p].version, alloc[p].row));
      end
      if (fill_done_valid[p]) begin
        assume (32'(fill_done[p].fill_idx) < Entries && entry_live_q[fill_done[p].fill_idx[0]]);
      end
    end
    if (&alloc_valid) assume (alloc[0].fill_idx != alloc[1].fill_idx);
    if (&fill_done_valid) assume (fill_done[0].fill_idx != fill_done[1].fill_idx);
  end

  always_ff @(posedge clk) begin
    if (!reset_done_q) begin
      token_pipe_q <= token_pipe_in;
      token_slot_q <= token_slot_in;
      token_seq_q  <= token_seq_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_inside_q <= 1'b0;
      token_left_q <= 1'b0;
      token_q <= '0;
      leader_done_q <= 1'b0;
      entry_live_q <= '0;
      entry_key_q <= '0;
      held_q <= '0;
      budget_q <= '0;
    end else begin
      if (token_accept[token_pipe_q]) begin
        token_inside_q <= 1'b1;
        token_q <= req[token_pipe_q];
        leader_done_q <= 1'b0;
      end else if (token_depart[token_pipe_q]) begin
        token_inside_q <= 1'b0;
        token_left_q   <= 1'b1;
      end
      if (token_inside_q && leader_done) leader_done_q <= 1'b1;

      for (int l = 0; l < NumPorts; l++) begin
        if (fill_done_valid[l]) entry_live_q[fill_done[l].fill_idx[0]] <= 1'b0;
        if (alloc_valid[l]) begin
          entry_live_q[alloc[l].fill_idx[0]] <= 1'b1;
          entry_key_q[alloc[l].fill_idx[0]] <= '{
              table_id: alloc[l].table_id,
              version: alloc[l].version,
              row: alloc[l].row
          };
        end
      end

      held_q <= held_q + count_t'(accept[token_pipe_q]) - count_t'(depart[token_pipe_q]);

      // the token may wait while a fill of its key is in flight, and is owed an exit
      // for every request its pipe holds once none is
      if (!token_inside_q || leader_live) begin
        budget_q <= held_q + count_t'(LeaveSlack);
      end else if (lookup_ready[token_pipe_q] && budget_q != '0) begin
        budget_q <= budget_q - 1'b1;
      end
    end
  end

  // properties
  for (genvar p = 0; p < NumPorts; p++) begin : g_pipe
    leave_once :
    assert property (@(posedge clk) !rst_n || !token_depart[p] ||
      token_inside_q && token_pipe_q == p[0]);
    leave_intact :
    assert property (@(posedge clk) !rst_n || !token_depart[p] || lookup[p] == token_q);
    follower_served :
    assert property (@(posedge clk) !rst_n || !token_depart[p] || !lookup_replay[p] ||
      leader_done_q);
  end

  leave_bound :
  assert property (@(posedge clk) !rst_n || !token_inside_q || budget_q != '0);

  // invariants of the harness
  held_range :
  assert property (@(posedge clk) !rst_n || !token_inside_q || held_q != '0);

endmodule

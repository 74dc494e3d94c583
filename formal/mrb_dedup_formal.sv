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
  logic [NumPorts-1:0] token_pick;
  logic token_taken_q;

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

  mrb_dedup_props #(
      .Cfg(Cfg)
  ) u_props (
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
      .token_pick     (token_pick)
  );

  function automatic logic small_key(input table_t table_id, input version_t version,
                                     input row_t row);
    return table_id < table_t'(2) && version < version_t'(2) && row < row_t'(2);
  endfunction

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      token_pick[p] = token_pipe_q == p[0] && req[p].slot == token_slot_q &&
          req[p].seq == token_seq_q;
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
      if (req_valid[p] && req_ready[p] && req[p].slot == token_slot_q &&
          req[p].seq == token_seq_q) begin
        assume (!token_taken_q && token_pipe_q == p[0]);
      end
      if (alloc_valid[p]) begin
        assume (32'(alloc[p].fill_idx) < Entries && !u_props.entry_live_q[alloc[p].fill_idx[0]]);
        assume (small_key(alloc[p].table_id, alloc[p].version, alloc[p].row));
      end
      if (fill_done_valid[p]) begin
        assume (32'(fill_done[p].fill_idx) < Entries &&
                u_props.entry_live_q[fill_done[p].fill_idx[0]]);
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
      token_taken_q <= 1'b0;
    end else if ((req_valid & req_ready & token_pick) != '0) begin
      token_taken_q <= 1'b1;
    end
  end

endmodule

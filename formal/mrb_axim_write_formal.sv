module mrb_axim_write_formal
  import mrb_pkg::*;
(
    input logic clk,
    input logic [NumWriteClients-1:0] run_valid,
    input write_run_t [NumWriteClients-1:0] run,
    input logic [NumWriteClients-1:0] beat_valid,
    input write_beat_t [NumWriteClients-1:0] beat,
    input logic aw_ready,
    input logic w_ready,
    input axi_b_t b,
    input logic b_valid
);

  // four write IDs and bursts of up to four beats
  function automatic mrb_cfg_t formal_cfg();
    mrb_cfg_t cfg;
    cfg = MrbDefaultCfg;
    cfg.write_ids = 4;
    cfg.max_burst_beats = 4;
    return cfg;
  endfunction

  localparam mrb_cfg_t Cfg = formal_cfg();
  localparam int unsigned Ids = Cfg.write_ids;
  localparam int unsigned Tags = 4;
  localparam int unsigned TagWidth = $clog2(Tags);
  localparam int unsigned QuietCycles = 4;

  typedef logic [TagWidth-1:0] tag_t;

  logic rst_n;
  logic reset_done_q = 1'b0;

  logic [NumWriteClients-1:0] run_ready;
  logic [NumWriteClients-1:0] beat_ready;
  logic [NumWriteClients-1:0] done_valid;
  write_done_t [NumWriteClients-1:0] done;
  axi_ax_t aw;
  logic aw_valid;
  axi_w_t w;
  logic w_valid;
  logic b_ready;

  // shadow of runs, beats owed and IDs outstanding
  logic [NumWriteClients-1:0][Tags-1:0] run_open_q;
  beat_count_t [NumWriteClients-1:0] owed_q;
  logic [NumWriteClients-1:0] run_held_q;
  write_run_t [NumWriteClients-1:0] run_q;
  logic [NumWriteClients-1:0] beat_held_q;
  logic [Ids-1:0] id_open_q;
  logic [2:0] quiet_q;
  logic quiet;

  // reset in the first cycle only
  always_ff @(posedge clk) reset_done_q <= 1'b1;
  assign rst_n = reset_done_q;

  mrb_axim_write #(
      .Cfg(Cfg)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .run_valid (run_valid),
      .run       (run),
      .run_ready (run_ready),
      .beat_valid(beat_valid),
      .beat      (beat),
      .beat_ready(beat_ready),
      .done_valid(done_valid),
      .done      (done),
      .aw        (aw),
      .aw_valid  (aw_valid),
      .aw_ready  (aw_ready),
      .w         (w),
      .w_valid   (w_valid),
      .w_ready   (w_ready),
      .b         (b),
      .b_valid   (b_valid),
      .b_ready   (b_ready)
  );

  // Clients hold a run and a beat until taken (the data of a beat is left free), use distinct tags for open runs and send
  // exactly the beats of the run they were granted. The memory answers only IDs whose AW it
  // took, at any time after the AW.
  always_comb begin
    for (int c = 0; c < NumWriteClients; c++) begin
      if (run_held_q[c]) begin
        assume (run_valid[c] && run[c].beats == run_q[c].beats && run[c].tag == run_q[c].tag);
        assume (run[c].addr[11:0] == run_q[c].addr[11:0]);
      end
      if (beat_held_q[c]) assume (beat_valid[c]);
      if (run_valid[c]) begin
        assume (run[c].beats != '0 && 32'(run[c].beats) <= MaxRowBeats);
        assume (run[c].addr[5:0] == '0);
        assume (32'(run[c].tag) < Tags);
        assume (!run_open_q[c][tag_t'(run[c].tag)]);
      end
      if (beat_valid[c]) begin
        assume (owed_q[c] != '0);
        assume (beat[c].last == (owed_q[c] == beat_count_t'(1)));
      end
    end
    if (b_valid) assume (32'(b.id) < Ids && id_open_q[b.id[1:0]]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_open_q <= '0;
      owed_q <= '0;
      run_held_q <= '0;
      run_q <= '0;
      beat_held_q <= '0;
      id_open_q <= '0;
    end else begin
      for (int c = 0; c < NumWriteClients; c++) begin
        run_held_q[c] <= run_valid[c] && !run_ready[c];
        run_q[c] <= run[c];
        beat_held_q[c] <= beat_valid[c] && !beat_ready[c];
        if (run_valid[c] && run_ready[c]) begin
          run_open_q[c][tag_t'(run[c].tag)] <= 1'b1;
          owed_q[c] <= run[c].beats;
        end else if (beat_valid[c] && beat_ready[c]) begin
          owed_q[c] <= owed_q[c] - 1'b1;
        end
        if (done_valid[c]) run_open_q[c][tag_t'(done[c].tag)] <= 1'b0;
      end
      if (aw_valid && aw_ready) id_open_q[aw.id[1:0]] <= 1'b1;
      if (b_valid && b_ready) id_open_q[b.id[1:0]] <= 1'b0;
    end
  end

  // every burst answered and every beat sent
  assign quiet = owed_q == '0 && !aw_valid && id_open_q == '0 && !b_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (!quiet) begin
      quiet_q <= '0;
    end else if (quiet_q != 3'(QuietCycles)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // Invariants that tie the shadow to the port's own state, so that induction closes. Every
  // write ID is in exactly one place: not yet handed out, queued for AW, open at the memory,
  // in the B register or back in the recycle FIFO. Every run slot is likewise fresh, recycled
  // or in use, and a run in use is open in the shadow under its client and tag.
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned RunSlots = Ids;

  logic [Ids-1:0][3:0] id_places;
  logic [RunSlots-1:0][3:0] run_places;
  logic [RunSlots-1:0] run_used;
  logic [RunSlots-1:0][3:0] run_bursts;
  logic [NumWriteClients-1:0][Tags-1:0] open_expected;
  logic stray_id;
  logic tag_clash;

  always_comb begin
    stray_id = 1'b0;
    for (int k = 0; k < FifoDepth; k++) begin
      if (32'(k) < 32'(u_dut.u_aw.count_q) &&
          32'(u_dut.u_aw.storage_q[2'(u_dut.u_aw.read_ptr_q + 2'(k))].id) >= Ids) begin
        stray_id = 1'b1;
      end
      if (32'(k) < 32'(u_dut.u_id_recycle.count_q) &&
          32'(u_dut.u_id_recycle.storage_q[2'(u_dut.u_id_recycle.read_ptr_q + 2'(k))]) >= Ids) begin
        stray_id = 1'b1;
      end
    end

    for (int i = 0; i < Ids; i++) begin
      id_places[i] = 4'(32'(i) >= 32'(u_dut.id_fresh_q)) + 4'(id_open_q[i]) +
          4'(u_dut.b_valid_q && u_dut.b_q.id == axi_id_t'(i));
      for (int k = 0; k < FifoDepth; k++) begin
        if (32'(k) < 32'(u_dut.u_aw.count_q) &&
            u_dut.u_aw.storage_q[2'(u_dut.u_aw.read_ptr_q + 2'(k))].id == axi_id_t'(i)) begin
          id_places[i] = id_places[i] + 1'b1;
        end
        if (32'(k) < 32'(u_dut.u_id_recycle.count_q) &&
            u_dut.u_id_recycle.storage_q[2'(u_dut.u_id_recycle.read_ptr_q + 2'(k))] ==
            axi_id_t'(i)) begin
          id_places[i] = id_places[i] + 1'b1;
        end
      end
    end

    for (int r = 0; r < RunSlots; r++) begin
      run_used[r] = u_dut.active_q && u_dut.run_slot_q == 2'(r) || u_dut.run_bursts_q[r] != '0;
      run_places[r] = 4'(32'(r) >= 32'(u_dut.run_fresh_q)) + 4'(run_used[r]);
      run_bursts[r] = 4'(u_dut.b_valid_q && u_dut.id_run_q[u_dut.b_q.id[1:0]] == 2'(r));
      for (int i = 0; i < Ids; i++) begin
        if (id_open_q[i] && u_dut.id_run_q[i] == 2'(r)) run_bursts[r] = run_bursts[r] + 1'b1;
      end
      for (int k = 0; k < FifoDepth; k++) begin
        if (32'(k) < 32'(u_dut.u_run_recycle.count_q) &&
            u_dut.u_run_recycle.storage_q[2'(u_dut.u_run_recycle.read_ptr_q + 2'(k))] ==
            2'(r)) begin
          run_places[r] = run_places[r] + 1'b1;
        end
        if (32'(k) < 32'(u_dut.u_aw.count_q) &&
            u_dut.id_run_q[u_dut.u_aw.storage_q[2'(u_dut.u_aw.read_ptr_q + 2'(k))].id[1:0]] ==
            2'(r)) begin
          run_bursts[r] = run_bursts[r] + 1'b1;
        end
      end
    end

    tag_clash = 1'b0;
    for (int r = 0; r < RunSlots; r++) begin
      for (int other = r + 1; other < RunSlots; other++) begin
        if (run_used[r] && run_used[other] &&
            u_dut.run_client_q[r] == u_dut.run_client_q[other] &&
            u_dut.run_tag_q[r] == u_dut.run_tag_q[other]) begin
          tag_clash = 1'b1;
        end
      end
      if (run_used[r] && u_dut.done_valid_q[u_dut.run_client_q[r]] &&
          u_dut.done_q[u_dut.run_client_q[r]].tag == u_dut.run_tag_q[r]) begin
        tag_clash = 1'b1;
      end
    end

    open_expected = '0;
    for (int r = 0; r < RunSlots; r++) begin
      if (run_used[r]) open_expected[u_dut.run_client_q[r]][u_dut.run_tag_q[r][1:0]] = 1'b1;
    end
    for (int c = 0; c < NumWriteClients; c++) begin
      if (u_dut.done_valid_q[c]) open_expected[c][u_dut.done_q[c].tag[1:0]] = 1'b1;
    end
  end

  for (genvar i = 0; i < Ids; i++) begin : g_id_match
    id_one_place :
    assert property (@(posedge clk) !rst_n || id_places[i] == 4'd1);
  end

  for (genvar r = 0; r < RunSlots; r++) begin : g_run_match
    run_one_place :
    assert property (@(posedge clk) !rst_n || run_places[r] == 4'd1);
    run_burst_count :
    assert property (@(posedge clk) !rst_n || u_dut.run_bursts_q[r] == beat_count_t'(run_bursts[r]));
    run_closed :
    assert property (@(posedge clk) !rst_n || !run_used[r] ||
      u_dut.run_closed_q[r] == !(u_dut.active_q && u_dut.run_slot_q == 2'(r)));
    run_tag_range :
    assert property (@(posedge clk) !rst_n || !run_used[r] || 32'(u_dut.run_tag_q[r]) < Tags);
  end

  for (genvar c = 0; c < NumWriteClients; c++) begin : g_client_match
    owed_match :
    assert property (@(posedge clk) !rst_n || owed_q[c] ==
      (u_dut.active_q && u_dut.client_q == 2'(c) ? u_dut.remaining_q : '0));
    done_tag_range :
    assert property (@(posedge clk) !rst_n || !u_dut.done_valid_q[c] ||
      32'(u_dut.done_q[c].tag) < Tags);
  end

  open_match :
  assert property (@(posedge clk) !rst_n || run_open_q == open_expected);
  fresh_range :
  assert property (@(posedge clk) !rst_n ||
    32'(u_dut.id_fresh_q) <= Ids && 32'(u_dut.run_fresh_q) <= RunSlots);
  fifo_pointers :
  assert property (@(posedge clk) !rst_n ||
    u_dut.u_aw.write_ptr_q == 2'(u_dut.u_aw.read_ptr_q + 2'(u_dut.u_aw.count_q)) &&
    u_dut.u_id_recycle.write_ptr_q ==
        2'(u_dut.u_id_recycle.read_ptr_q + 2'(u_dut.u_id_recycle.count_q)) &&
    u_dut.u_run_recycle.write_ptr_q ==
        2'(u_dut.u_run_recycle.read_ptr_q + 2'(u_dut.u_run_recycle.count_q)));
  fifo_counts :
  assert property (@(posedge clk) !rst_n || 32'(u_dut.u_aw.count_q) <= FifoDepth &&
    32'(u_dut.u_id_recycle.count_q) <= FifoDepth && 32'(u_dut.u_run_recycle.count_q) <= FifoDepth);
  intake_counts :
  assert property (@(posedge clk) !rst_n || (u_dut.active_q ?
    u_dut.remaining_q != '0 && u_dut.burst_left_q <= u_dut.remaining_q &&
    32'(u_dut.burst_left_q) <= Cfg.max_burst_beats : u_dut.remaining_q == '0 &&
    u_dut.burst_left_q == '0));
  one_done :
  assert property (@(posedge clk) !rst_n ||
    (u_dut.done_valid_q & (u_dut.done_valid_q - 1'b1)) == '0);
  tags_distinct :
  assert property (@(posedge clk) !rst_n || !tag_clash);
  no_stray_id :
  assert property (@(posedge clk) !rst_n || !stray_id);
  b_one_run :
  assert property (@(posedge clk) !rst_n || !u_dut.b_valid_q || 32'(u_dut.b_q.id) < Ids);

  // properties
  id_in_range :
  assert property (@(posedge clk) !rst_n || !aw_valid || 32'(aw.id) < Ids);
  id_unique :
  assert property (@(posedge clk) !rst_n || !(aw_valid && aw_ready) || !id_open_q[aw.id[1:0]]);
  done_once_0 :
  assert property (@(posedge clk)
    !rst_n || !done_valid[0] || 32'(done[0].tag) < Tags && run_open_q[0][tag_t'(done[0].tag)]);
  done_once_1 :
  assert property (@(posedge clk)
    !rst_n || !done_valid[1] || 32'(done[1].tag) < Tags && run_open_q[1][tag_t'(done[1].tag)]);
  done_once_2 :
  assert property (@(posedge clk)
    !rst_n || !done_valid[2] || 32'(done[2].tag) < Tags && run_open_q[2][tag_t'(done[2].tag)]);
  done_once_3 :
  assert property (@(posedge clk)
    !rst_n || !done_valid[3] || 32'(done[3].tag) < Tags && run_open_q[3][tag_t'(done[3].tag)]);
  none_lost :
  assert property (@(posedge clk)
    !rst_n || !quiet || quiet_q != 3'(QuietCycles) || run_open_q == '0);

endmodule

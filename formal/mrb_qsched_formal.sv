module mrb_qsched_formal
  import mrb_pkg::*;
  import mrb_fetch_pkg::*;
(
    input logic clk,
    input queue_cfg_t [MaxQueues-1:0] queue_cfg,
    input ring_idx_t [MaxQueues-1:0] queue_producer,
    input logic [MaxQueues-1:0] queue_intake_hold,
    input logic job_take_valid,
    input queue_t job_take_queue,
    input logic [MaxQueues-1:0] offer_valid,
    input bag_offer_t [MaxQueues-1:0] offer,
    input logic grant_ready,
    input logic [NumPorts-1:0] slot_free_valid,
    input slot_free_t [NumPorts-1:0] slot_free,
    input logic [NumPorts-1:0] aux_req_valid,
    input aux_req_t [NumPorts-1:0] aux_req
);

  // three queues and two slots per pipe
  function automatic mrb_cfg_t formal_cfg();
    mrb_cfg_t cfg;
    cfg = MrbDefaultCfg;
    cfg.num_queues = 3;
    cfg.slots_per_pipe = 2;
    return cfg;
  endfunction

  localparam mrb_cfg_t Cfg = formal_cfg();
  localparam int unsigned NumQueues = Cfg.num_queues;
  localparam int unsigned SlotsPerPipe = Cfg.slots_per_pipe;
  localparam int unsigned CountWidth = 8;
  localparam int unsigned NumLevels = 4;
  localparam int unsigned WaitLimit = 64;

  typedef logic [CountWidth-1:0] count_t;

  logic rst_n;
  logic reset_done_q = 1'b0;

  ring_idx_t [MaxQueues-1:0] queue_consumer;
  logic [MaxQueues-1:0] job_pending;
  logic grant_valid;
  dispatch_grant_t grant;
  logic [MaxQueues-1:0] queue_busy;

  // a grant registered but not yet taken
  logic pending;
  assign pending = u_dut.grant_valid_q;

  // A descriptor read is open from the first cycle its request shows at the port until its job is
  // taken, as the checker counts it. The request stays on the port until the port takes it.
  logic [MaxQueues-1:0] desc_seen;
  logic [MaxQueues-1:0] desc_new;
  logic [MaxQueues-1:0] desc_open;
  logic [MaxQueues-1:0] job_pending_last_q;

  // shadow of slot ownership and bags in flight
  logic [NumPorts-1:0][SlotsPerPipe-1:0] owned_q;
  queue_t [NumPorts-1:0][SlotsPerPipe-1:0] owner_q;
  count_t [NumQueues-1:0] inflight_q;

  // slots kept for queues with no bag in flight, a pending grant counted in flight
  count_t [NumQueues-1:0] held;
  count_t free_slots;
  count_t idle_queues;
  logic [NumQueues-1:0] allowed;

  // queue state one cycle back, when a fresh grant was decided
  logic grant_held_q;
  logic [NumQueues-1:0] eligible;
  logic [NumQueues-1:0] eligible_q;
  logic [NumQueues-1:0][1:0] level_q;
  logic [NumQueues-1:0] credit;
  logic [NumQueues-1:0] credit_q;
  logic [NumQueues-1:0] blocking;
  logic [NumLevels-1:0] level_refillable;
  logic [NumLevels-1:0] level_refillable_q;
  logic fresh;
  logic higher_in_credit;
  logic higher_refillable;

  // reset in the first cycle only
  always_ff @(posedge clk) reset_done_q <= 1'b1;
  assign rst_n = reset_done_q;

  mrb_qsched #(
      .Cfg(Cfg)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .queue_cfg        (queue_cfg),
      .queue_producer   (queue_producer),
      .queue_consumer   (queue_consumer),
      .queue_intake_hold(queue_intake_hold),
      .job_pending      (job_pending),
      .job_take_valid   (job_take_valid),
      .job_take_queue   (job_take_queue),
      .offer_valid      (offer_valid),
      .offer            (offer),
      .grant_valid      (grant_valid),
      .grant            (grant),
      .grant_ready      (grant_ready),
      .slot_free_valid  (slot_free_valid),
      .slot_free        (slot_free),
      .aux_req_valid    (aux_req_valid),
      .aux_req          (aux_req),
      .queue_busy       (queue_busy)
  );

  mrb_qsched_props #(
      .Cfg(Cfg)
  ) u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_take_valid(job_take_valid),
      .job_take_queue(job_take_queue),
      .aux_req_valid (aux_req_valid),
      .aux_req       (aux_req),
      .queue_busy    (queue_busy)
  );

  // environment
  always_comb begin
    for (int q = NumQueues; q < MaxQueues; q++) begin
      assume (!offer_valid[q]);
      assume (!desc_seen[q]);
    end
    if (job_take_valid) begin
      assume (32'(job_take_queue) < NumQueues);
      assume (queue_producer[job_take_queue] != queue_consumer[job_take_queue]);
    end
    for (int lane = 0; lane < NumPorts; lane++) begin
      if (slot_free_valid[lane]) begin
        assume (32'(slot_free[lane].slot) < SlotsPerPipe);
        assume (owned_q[slot_free[lane].pipe][slot_free[lane].slot]);
        assume (slot_free[lane].queue_id == owner_q[slot_free[lane].pipe][slot_free[lane].slot]);
      end
    end
    if (&slot_free_valid) begin
      assume (slot_free[0].pipe != slot_free[1].pipe || slot_free[0].slot != slot_free[1].slot);
    end

    // A new descriptor request follows a pending job by a cycle and needs the queue's last read
    // taken. A take needs an open read whose request has left the port.
    for (int q = 0; q < NumQueues; q++) begin
      if (desc_new[q]) assume (job_pending_last_q[q] && !desc_open[q]);
    end
    if (job_take_valid) assume (desc_open[job_take_queue] && !desc_seen[job_take_queue]);
  end

  always_comb begin
    desc_seen = u_props.seen;
    desc_new  = u_props.fresh;
    for (int q = 0; q < MaxQueues; q++) desc_open[q] = u_props.reads_q[q] != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_pending_last_q <= '0;
    end else begin
      job_pending_last_q <= job_pending;
    end
  end

  // shadow state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
      owner_q <= '0;
      inflight_q <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        count_t freed;
        freed = '0;
        for (int lane = 0; lane < NumPorts; lane++) begin
          if (slot_free_valid[lane] && slot_free[lane].queue_id == queue_t'(q))
            freed = freed + 1'b1;
        end
        inflight_q[q] <= inflight_q[q] - freed +
            count_t'(grant_valid && grant_ready && grant.queue_id == queue_t'(q));
      end
      for (int lane = 0; lane < NumPorts; lane++) begin
        if (slot_free_valid[lane]) owned_q[slot_free[lane].pipe][slot_free[lane].slot] <= 1'b0;
      end
      if (grant_valid && grant_ready) begin
        owned_q[grant.pipe][grant.slot[0]] <= 1'b1;
        owner_q[grant.pipe][grant.slot[0]] <= grant.queue_id;
      end
    end
  end

  // A queue with no bag in flight may take any free slot, and a queue with bags in flight only one
  // beyond those kept for the queues with none.
  always_comb begin
    free_slots  = count_t'(NumPorts * SlotsPerPipe);
    idle_queues = '0;
    for (int q = 0; q < NumQueues; q++) begin
      held[q] = inflight_q[q] + count_t'(pending && u_dut.grant_q.queue_id == queue_t'(q));
      free_slots = free_slots - held[q];
      idle_queues = idle_queues + count_t'(held[q] == '0);
    end
    for (int q = 0; q < NumQueues; q++) begin
      allowed[q] = held[q] == '0 ? free_slots != '0 : free_slots > idle_queues;
    end
  end

  // A queue that holds the pending grant is not eligible for the next one, and neither is a
  // queue whose grant is withdrawn, because its offer is low.
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      count_t cap;
      cap = queue_cfg[q].slot_cap == '0 ? count_t'(NumPorts * MaxSlotsPerPipe) :
          count_t'(queue_cfg[q].slot_cap);
      eligible[q] = queue_cfg[q].enable && !queue_cfg[q].pause && offer_valid[q] &&
          inflight_q[q] < cap && !(grant_valid && grant.queue_id == queue_t'(q)) && allowed[q];
    end
  end

  // A level can be refilled when it has an eligible queue, none of them in credit, and no queue
  // in credit with work left below its cap is waited for, or the wait has run out. Credit and the
  // wait count have no port, so they are read from the scheduler.
  always_comb begin
    level_refillable = '0;
    for (int q = 0; q < NumQueues; q++) begin
      count_t cap;
      count_t inflight;
      cap = queue_cfg[q].slot_cap == '0 ? count_t'(NumPorts * MaxSlotsPerPipe) :
          count_t'(queue_cfg[q].slot_cap);
      inflight = inflight_q[q] + count_t'(pending && u_dut.grant_q.queue_id == queue_t'(q));
      credit[q] = $signed(u_dut.deficit_q[q]) > 0;
      blocking[q] = queue_cfg[q].enable && !queue_cfg[q].pause && credit[q] && inflight < cap &&
          (offer_valid[q] || u_dut.pending_q[q] || inflight != '0);
    end
    for (int l = 0; l < NumLevels; l++) begin
      logic any_eligible;
      logic any_credit;
      logic any_blocking;
      any_eligible = 1'b0;
      any_credit   = 1'b0;
      any_blocking = 1'b0;
      for (int q = 0; q < NumQueues; q++) begin
        if (queue_cfg[q].priority_level == 2'(l)) begin
          any_eligible = any_eligible || eligible[q];
          any_credit   = any_credit || eligible[q] && credit[q];
          any_blocking = any_blocking || blocking[q];
        end
      end
      level_refillable[l] = any_eligible && !any_credit &&
          (!any_blocking || u_dut.wait_q[l] == 7'(WaitLimit));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_held_q <= 1'b0;
      eligible_q <= '0;
      credit_q <= '0;
      level_refillable_q <= '0;
      level_q <= '0;
    end else begin
      grant_held_q <= grant_valid && !grant_ready;
      eligible_q <= eligible;
      credit_q <= credit;
      level_refillable_q <= level_refillable;
      for (int q = 0; q < NumQueues; q++) level_q[q] <= queue_cfg[q].priority_level;
    end
  end

  assign fresh = grant_valid && !grant_held_q;

  always_comb begin
    higher_in_credit  = 1'b0;
    higher_refillable = 1'b0;
    for (int q = 0; q < NumQueues; q++) begin
      if (eligible_q[q] && credit_q[q] && level_q[q] > level_q[grant.queue_id[1:0]]) begin
        higher_in_credit = 1'b1;
      end
    end
    for (int l = 0; l < NumLevels; l++) begin
      if (level_refillable_q[l] && 2'(l) > level_q[grant.queue_id[1:0]]) higher_refillable = 1'b1;
    end
  end

  // Invariants that tie the shadow to the scheduler's own state, so that induction closes. A
  // grant that is registered but not yet taken already counts in flight and holds its slot.
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue_match
    logic [2:0] owned_count;
    always_comb begin
      owned_count = '0;
      for (int p = 0; p < NumPorts; p++) begin
        for (int s = 0; s < SlotsPerPipe; s++) begin
          owned_count = owned_count + 3'(owned_q[p][s] && owner_q[p][s] == queue_t'(q));
        end
      end
    end

    inflight_match :
    assert property (@(posedge clk) !rst_n || u_dut.inflight_q[q] == inflight_q[q] +
      count_t'(pending && u_dut.grant_q.queue_id == queue_t'(q)));
    inflight_owned :
    assert property (@(posedge clk) !rst_n || inflight_q[q] == count_t'(owned_count));
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_pipe_match
    for (genvar s = 0; s < SlotsPerPipe; s++) begin : g_slot_match
      free_match :
      assert property (@(posedge clk) !rst_n || u_dut.free_map_q[p][s] == !(owned_q[p][s] ||
        pending && u_dut.grant_q.pipe == p[0] && u_dut.grant_q.slot == slot_t'(s)));
    end
    for (genvar s = 0; s < SlotsPerPipe; s++) begin : g_owner_range
      owner_range :
      assert property (@(posedge clk) !rst_n || !owned_q[p][s] || 32'(owner_q[p][s]) < NumQueues);
    end
    free_unused :
    assert property (@(posedge clk) !rst_n || (u_dut.free_map_q[p] >> SlotsPerPipe) == '0);
    free_count_match :
    assert property (@(posedge clk) !rst_n ||
      u_dut.free_count_q[p] == 7'(u_dut.free_map_q[p][0]) + 7'(u_dut.free_map_q[p][1]));
  end

  margin_match :
  assert property (@(posedge clk) !rst_n || 32'(u_dut.margin_q) + 32'(idle_queues) == 32'(free_slots));

  pending_range :
  assert property (@(posedge clk) !rst_n || !pending ||
    32'(u_dut.grant_q.slot) < SlotsPerPipe && 32'(u_dut.grant_q.queue_id) < NumQueues);
  pending_not_owned :
  assert property (@(posedge clk) !rst_n || !pending ||
    !owned_q[u_dut.grant_q.pipe][u_dut.grant_q.slot[0]]);
  pending_hot :
  assert property (@(posedge clk) !rst_n || !pending ||
    u_dut.grant_hot_q == NumQueues'(1) << u_dut.grant_q.queue_id);
  held_pending :
  assert property (@(posedge clk) !rst_n || !grant_held_q || pending);

  // properties
  slots_kept :
  assert property (@(posedge clk) !rst_n || free_slots >= idle_queues);
  slot_in_range :
  assert property (@(posedge clk) !rst_n || !grant_valid || 32'(grant.slot) < SlotsPerPipe);
  slot_unique :
  assert property (@(posedge clk) !rst_n || !grant_valid || !owned_q[grant.pipe][grant.slot[0]]);
  grant_offered :
  assert property (@(posedge clk)
    !rst_n || !grant_valid || 32'(grant.queue_id) < NumQueues && offer_valid[grant.queue_id]);
  grant_eligible :
  assert property (@(posedge clk) !rst_n || !fresh || eligible_q[grant.queue_id[1:0]]);
  strict_priority :
  assert property (@(posedge clk) !rst_n || !fresh || !higher_in_credit);
  refill_first :
  assert property (@(posedge clk) !rst_n || !fresh || !higher_refillable);
  one_read :
  assert property (@(posedge clk) !rst_n || u_props.reads_q[0] <= 2'd1 &&
    u_props.reads_q[1] <= 2'd1 && u_props.reads_q[2] <= 2'd1);
  desc_open_match :
  assert property (@(posedge clk)
    !rst_n || desc_open[NumQueues-1:0] == u_dut.desc_open_q[NumQueues-1:0]);
  pending_last_match :
  assert property (@(posedge clk)
    !rst_n || (job_pending_last_q[NumQueues-1:0] & ~u_dut.pending_last_q[NumQueues-1:0]) == '0);

endmodule

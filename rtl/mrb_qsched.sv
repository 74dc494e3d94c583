module mrb_qsched
  import mrb_pkg::*;
  import mrb_fetch_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input queue_cfg_t [MaxQueues-1:0] queue_cfg,
    input ring_idx_t [MaxQueues-1:0] queue_producer,
    output ring_idx_t [MaxQueues-1:0] queue_consumer,
    input logic [MaxQueues-1:0] queue_intake_hold,
    output logic [MaxQueues-1:0] job_pending,
    input logic job_take_valid,
    input queue_t job_take_queue,
    input logic [MaxQueues-1:0] offer_valid,
    input bag_offer_t [MaxQueues-1:0] offer,
    output logic grant_valid,
    output dispatch_grant_t grant,
    input logic grant_ready,
    input logic [NumPorts-1:0] slot_free_valid,
    input slot_free_t [NumPorts-1:0] slot_free,
    input logic [NumPorts-1:0] aux_req_valid,
    input aux_req_t [NumPorts-1:0] aux_req,
    output logic [MaxQueues-1:0] queue_busy
);

  localparam int unsigned NumQueues = Cfg.num_queues;
  localparam int unsigned SlotsPerPipe = Cfg.slots_per_pipe;
  localparam int unsigned QueueIndexWidth = NumQueues > 1 ? $clog2(NumQueues) : 1;
  localparam int unsigned SlotIndexWidth = SlotsPerPipe > 1 ? $clog2(SlotsPerPipe) : 1;
  localparam int unsigned NumLevels = 4;
  localparam int unsigned CostWidth = SeqWidth + 1;
  localparam int unsigned QuantumShift = 5;
  localparam int unsigned QuantumWidth = 8 + QuantumShift;
  localparam int unsigned DeficitWidth = CostWidth + 2;
  localparam int unsigned InflightWidth = $clog2(NumPorts * MaxSlotsPerPipe + 1);
  localparam int unsigned FreeCountWidth = $clog2(SlotsPerPipe + 1);
  localparam int unsigned WaitLimit = 64;
  localparam int unsigned WaitWidth = $clog2(WaitLimit + 1);
  localparam int unsigned TotalSlots = NumPorts * SlotsPerPipe;
  localparam logic [InflightWidth-1:0] DefaultCap = InflightWidth'(Cfg.queue_slot_cap);
  localparam logic signed [DeficitWidth-1:0] MaxCredit = DeficitWidth'(2 * 255 << QuantumShift);

  typedef logic signed [DeficitWidth-1:0] deficit_t;
  typedef logic [InflightWidth-1:0] inflight_t;
  typedef logic [FreeCountWidth-1:0] free_count_t;
  typedef logic [SlotsPerPipe-1:0] slot_map_t;
  typedef logic [SlotIndexWidth-1:0] slot_index_t;
  typedef logic [QueueIndexWidth-1:0] queue_index_t;

  // per queue state
  ring_idx_t       [NumQueues-1:0]                consumer_q;
  deficit_t        [NumQueues-1:0]                deficit_q;
  inflight_t       [NumQueues-1:0]                inflight_q;
  logic            [NumLevels-1:0][NumQueues-1:0] rr_mask_q;
  logic            [NumQueues-1:0]                pending_q;
  logic            [CostWidth-1:0]                grant_cost_q;
  logic            [NumLevels-1:0][WaitWidth-1:0] wait_q;
  logic            [NumQueues-1:0]                desc_open_q;
  logic            [NumQueues-1:0]                pending_last_q;

  // per pipe slot state
  slot_map_t       [ NumPorts-1:0]                free_map_q;
  free_count_t     [ NumPorts-1:0]                free_count_q;
  logic                                           last_pipe_q;

  // free slots less queues with no bag in flight
  inflight_t                                      margin_q;

  logic                                           grant_valid_q;
  dispatch_grant_t                                grant_q;
  logic            [NumQueues-1:0]                grant_hot_q;

  // queue status
  logic            [NumQueues-1:0]                active;
  logic            [NumQueues-1:0]                idle;
  logic            [NumQueues-1:0]                permit;
  logic            [NumQueues-1:0]                eligible;
  logic            [NumQueues-1:0]                waiting;
  logic            [NumQueues-1:0]                credit;
  logic            [NumQueues-1:0]                backlog;
  logic            [NumQueues-1:0]                blocking;
  logic            [NumQueues-1:0]                refund;
  deficit_t        [NumQueues-1:0]                restored;
  logic            [CostWidth-1:0]                pick_cost;
  logic            [NumLevels-1:0][NumQueues-1:0] level_member;
  inflight_t       [NumQueues-1:0]                cap;
  deficit_t        [NumQueues-1:0]                charged;
  deficit_t        [NumQueues-1:0]                refilled;

  // decision
  logic                                           slot_available;
  logic                                           spare;
  logic                                           load;
  logic                                           withdrawn;
  logic            [NumLevels-1:0]                level_eligible;
  logic            [NumLevels-1:0]                level_credit;
  logic            [NumLevels-1:0]                level_waiting;
  logic            [NumLevels-1:0]                level_blocked;
  logic            [NumLevels-1:0]                level_stalled;
  logic            [NumLevels-1:0]                level_ready;
  logic            [NumLevels-1:0]                top_level;
  logic            [NumQueues-1:0]                top_members;
  logic            [NumQueues-1:0]                top_eligible;
  logic            [NumQueues-1:0]                candidates;
  logic            [NumQueues-1:0]                masked_candidates;
  logic            [NumQueues-1:0]                top_mask;
  logic            [NumQueues-1:0]                masked_pick;
  logic            [NumQueues-1:0]                masked_above;
  queue_index_t                                   masked_index;
  logic                                           masked_valid;
  logic            [NumQueues-1:0]                candidate_pick;
  logic            [NumQueues-1:0]                candidate_above;
  queue_index_t                                   candidate_index;
  logic            [NumQueues-1:0]                pick;
  logic            [NumQueues-1:0]                pick_above;
  queue_t                                         pick_queue;
  logic            [NumQueues-1:0]                granted_queue;
  logic                                           decide;
  logic                                           issue;
  logic                                           refill;
  logic                                           pick_pipe;
  slot_index_t     [ NumPorts-1:0]                first_free;
  slot_t                                          pick_slot;

  // slot returns
  logic            [ NumPorts-1:0]                pipe_taken;
  logic            [ NumPorts-1:0][          1:0] pipe_returned;
  logic            [NumQueues-1:0][ NumPorts-1:0] queue_freed;
  logic            [NumQueues-1:0]                drained;
  logic            [ NumPorts-1:0]                lane_drained;
  logic                                           withdraw_drained;
  logic            [ NumPorts-1:0]                freed_granted;
  logic                                           same_queue;
  logic            [          1:0]                drained_count;
  logic            [          1:0]                returned_count;
  logic                                           spare_taken;

  // descriptor reads
  logic            [NumQueues-1:0]                desc_seen;

  // ring consumers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumer_q <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        if (job_take_valid && job_take_queue == queue_t'(q)) consumer_q[q] <= consumer_q[q] + 1'b1;
      end
    end
  end

  // Queues beyond the configured count read as idle. The hold is applied again after the
  // register, because it follows the consumer one cycle late and a take in the last cycle may
  // have used the final completion entry.
  always_comb begin
    queue_consumer = '0;
    job_pending = '0;
    for (int q = 0; q < NumQueues; q++) begin
      queue_consumer[q] = consumer_q[q];
      job_pending[q] = pending_q[q] && !queue_intake_hold[q];
    end
  end

  // Pending is registered against the consumer as it will be after this cycle's take, so the
  // queue just taken never shows a stale pending job.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        ring_idx_t consumer_next;
        consumer_next = consumer_q[q] +
            ring_idx_t'(job_take_valid && job_take_queue == queue_t'(q));
        pending_q[q] <= queue_cfg[q].enable && !queue_intake_hold[q] &&
            queue_producer[q] != consumer_next;
      end
    end
  end


  // A descriptor read is open from the cycle its request shows at the port until the job is
  // taken. Every read that is requested completes and is taken, also after the queue is disabled.
  always_comb begin
    desc_seen = '0;
    for (int p = 0; p < NumPorts; p++) begin
      aux_tag_t tag;
      tag = aux_tag_t'(aux_req[p].tag);
      for (int q = 0; q < NumQueues; q++) begin
        if (aux_req_valid[p] && tag.kind == TagDesc && tag.payload[QueueWidth-1:0] == queue_t'(q)) begin
          desc_seen[q] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_open_q <= '0;
      pending_last_q <= '0;
    end else begin
      pending_last_q <= pending_q;
      for (int q = 0; q < NumQueues; q++) begin
        if (desc_seen[q]) begin
          desc_open_q[q] <= 1'b1;
        end else if (job_take_valid && job_take_queue == queue_t'(q)) begin
          desc_open_q[q] <= 1'b0;
        end
      end
    end
  end

  // The fetch unit registers a descriptor request once before the port, so a queue stays busy
  // for one cycle after its pending job is withdrawn, until an open read shows.
  always_comb begin
    queue_busy = '0;
    for (int q = 0; q < NumQueues; q++) begin
      queue_busy[q] = pending_q[q] || pending_last_q[q] || desc_open_q[q] || inflight_q[q] != '0;
    end
  end

  // eligibility
  assign slot_available = free_count_q[0] != '0 || free_count_q[1] != '0;

  // One slot is kept for every queue with no bag in flight, enabled or not, because bags parked
  // on a locked row hold their slots until the release. A queue with bags in flight takes only
  // a slot beyond those kept for the others.
  assign spare = margin_q != '0;

  // A job that stops withdraws its offer, and a grant already made for it is dropped. The
  // scheduler reads its own grant from a one-hot copy, so grant_q drives only the fetch unit.
  assign withdrawn = grant_valid_q && (offer_valid[NumQueues-1:0] & grant_hot_q) == '0;
  assign load = !grant_valid_q || grant_ready || withdrawn;

  always_comb begin
    active = '0;
    waiting = '0;
    eligible = '0;
    credit = '0;
    level_member = '0;
    cap = '0;
    charged = '0;
    refilled = '0;
    for (int q = 0; q < NumQueues; q++) begin
      logic [QuantumWidth-1:0] quantum;
      logic [CostWidth-1:0] cost;
      deficit_t sum;
      deficit_t limit;

      cap[q] = queue_cfg[q].slot_cap == '0 ? DefaultCap : inflight_t'(queue_cfg[q].slot_cap);
      active[q] = queue_cfg[q].enable && !queue_cfg[q].pause;
      idle[q] = inflight_q[q] == '0;
      permit[q] = idle[q] ? slot_available : spare;
      waiting[q] = active[q] && offer_valid[q] && inflight_q[q] < cap[q] && !granted_queue[q];
      eligible[q] = waiting[q] && permit[q];
      credit[q] = deficit_q[q] > 0;
      level_member[queue_cfg[q].priority_level][q] = active[q];

      // a queue with work left that holds credit keeps the level from refilling
      backlog[q] = active[q] && (offer_valid[q] || pending_q[q] || inflight_q[q] != '0);
      blocking[q] = backlog[q] && credit[q] && inflight_q[q] < cap[q];

      // a withdrawn grant gives its charge back
      refund[q] = withdrawn && grant_hot_q[q];
      restored[q] = deficit_q[q] + (refund[q] ? deficit_t'(grant_cost_q) : '0);

      // charge by rows, an empty bag costs one
      cost = offer[q].rows == '0 ? CostWidth'(1) : offer[q].rows;
      charged[q] = deficit_q[q] - deficit_t'(cost);

      // weight zero counts as one
      quantum = {(queue_cfg[q].weight == '0 ? 8'd1 : queue_cfg[q].weight), QuantumShift'(0)};
      sum = restored[q] + deficit_t'(quantum);

      // A queue without work keeps its refill up to one quantum instead of losing it. Its offer
      // can be missing for a whole offsets read while none of its bags is in flight, and
      // dropping the credit then cost it the round.
      limit = backlog[q] ? deficit_t'({quantum, 1'b0}) : deficit_t'(quantum);
      refilled[q] = sum > limit ? limit : sum;
    end
  end

  // A level is ready when an eligible queue of it holds credit or when it can be refilled now.
  // A level that waits for a queue in credit, late or not allowed a slot, is skipped, so the
  // levels below it are served during the wait. The wait leaves out the slot test, because with
  // every slot in use the levels below take each freed slot, and a count that restarted then
  // would never run out. A queue in credit that waits without a slot it may take does not stop
  // the count, or an idle queue of its level out of credit would never see a refill.
  always_comb begin
    for (int l = 0; l < NumLevels; l++) begin
      level_eligible[l] = (eligible & level_member[l]) != '0;
      level_credit[l] = (eligible & credit & level_member[l]) != '0;
      level_waiting[l] = (waiting & level_member[l]) != '0;
      level_blocked[l] = (blocking & level_member[l]) != '0;
      level_stalled[l] = level_waiting[l] && !level_credit[l] && level_blocked[l];
      level_ready[l] = level_credit[l] ||
          (level_eligible[l] && (!level_blocked[l] || wait_q[l] == WaitWidth'(WaitLimit)));
    end
  end

  // strict priority, level 3 first
  always_comb begin
    top_level = '0;
    for (int l = 0; l < NumLevels; l++) begin
      if (level_ready[l]) top_level = NumLevels'(1) << l;
    end
    top_members = '0;
    top_mask = '0;
    for (int l = 0; l < NumLevels; l++) begin
      if (top_level[l]) begin
        top_members = level_member[l];
        top_mask = rr_mask_q[l];
      end
    end
  end

  assign top_eligible = eligible & top_members;
  assign candidates = top_eligible & credit;
  assign masked_candidates = candidates & top_mask;

  // round robin among queues in credit, lowest first above the last pick
  mrb_prio_enc #(
      .Width(NumQueues)
  ) u_masked_enc (
      .request    (masked_candidates),
      .grant      (masked_pick),
      .grant_index(masked_index),
      .grant_valid(masked_valid),
      .above      (masked_above)
  );

  mrb_prio_enc #(
      .Width(NumQueues)
  ) u_candidate_enc (
      .request    (candidates),
      .grant      (candidate_pick),
      .grant_index(candidate_index),
      .grant_valid(),
      .above      (candidate_above)
  );

  assign pick = masked_valid ? masked_pick : candidate_pick;
  assign pick_queue = queue_t'(masked_valid ? masked_index : candidate_index);
  assign pick_above = masked_valid ? masked_above : candidate_above;

  // Refill a level only when no queue of it with work left holds credit. A queue in credit
  // that is between two offers, or whose grant is being taken, is waited for. Refilling as
  // soon as the eligible queues ran dry would top up the light queues while the heavy ones
  // still had credit, and every queue would get the same number of bags. The wait is bounded
  // so that a queue stalled on its offsets costs its own level at most WaitLimit cycles.
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      granted_queue[q] = grant_valid_q && grant_hot_q[q];
    end
  end

  assign decide = load && level_ready != '0;
  assign issue  = decide && candidates != '0;
  assign refill = decide && candidates == '0;

  // wait counts per level in cycles, cleared by the level's refill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int l = 0; l < NumLevels; l++) begin
        if (!level_stalled[l] || (refill && top_level[l])) begin
          wait_q[l] <= '0;
        end else if (wait_q[l] != WaitWidth'(WaitLimit)) begin
          wait_q[l] <= wait_q[l] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    pick_cost = '0;
    for (int q = 0; q < NumQueues; q++) begin
      if (pick[q]) pick_cost = offer[q].rows == '0 ? CostWidth'(1) : offer[q].rows;
    end
  end

  // pipe with more free slots, ties alternate
  assign pick_pipe = free_count_q[1] > free_count_q[0] ||
      (free_count_q[1] == free_count_q[0] && !last_pipe_q);

  // lowest free slot of each pipe
  for (genvar p = 0; p < NumPorts; p++) begin : g_free_enc
    mrb_prio_enc #(
        .Width(SlotsPerPipe)
    ) u_free_enc (
        .request    (free_map_q[p]),
        .grant      (),
        .grant_index(first_free[p]),
        .grant_valid(),
        .above      ()
    );
  end

  assign pick_slot = slot_t'(first_free[pick_pipe]);

  // deficit and round robin state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q <= '0;
      rr_mask_q <= '1;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        if (issue && pick[q]) begin
          deficit_q[q] <= charged[q];
        end else if (refill && top_members[q]) begin
          deficit_q[q] <= refilled[q];
        end else if (refund[q]) begin
          deficit_q[q] <= restored[q];
        end
      end
      for (int l = 0; l < NumLevels; l++) begin
        if (issue && top_level[l]) rr_mask_q[l] <= pick_above;
      end
    end
  end

  // in flight bags per queue
  always_comb begin
    queue_freed = '0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int q = 0; q < NumQueues; q++) begin
        if (slot_free_valid[p] && slot_free[p].queue_id == queue_t'(q)) queue_freed[q][p] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        inflight_q[q] <= inflight_q[q] + inflight_t'(issue && pick[q]) -
            inflight_t'(queue_freed[q][0]) - inflight_t'(queue_freed[q][1]) -
            inflight_t'(refund[q]);
      end
    end
  end

  // Slot margin, kept by events. At most three queues drain at once, one per return, so each
  // return lane looks up its own queue and a queue named by two lanes counts once. A queue
  // granted in the cycle of its last return counts as drained and then granted while idle.
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      drained[q] = !idle[q] && inflight_q[q] == inflight_t'(queue_freed[q][0]) +
          inflight_t'(queue_freed[q][1]) + inflight_t'(refund[q]);
    end
    lane_drained = '0;
    withdraw_drained = 1'b0;
    freed_granted = '0;
    for (int q = 0; q < NumQueues; q++) begin
      for (int lane = 0; lane < NumPorts; lane++) begin
        if (queue_freed[q][lane] && drained[q]) lane_drained[lane] = 1'b1;
        if (queue_freed[q][lane] && grant_hot_q[q]) freed_granted[lane] = 1'b1;
      end
      if (refund[q] && drained[q]) withdraw_drained = 1'b1;
    end
    same_queue = slot_free_valid[0] && slot_free_valid[1] &&
        slot_free[0].queue_id == slot_free[1].queue_id;
    drained_count = 2'(lane_drained[0]) + 2'(lane_drained[1] && !same_queue) +
        2'(withdraw_drained && freed_granted == '0);
    returned_count = pipe_returned[0] + pipe_returned[1];
    spare_taken = issue && (pick & ~idle & ~drained) != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      margin_q <= inflight_t'(TotalSlots - NumQueues);
    end else begin
      margin_q <= margin_q + inflight_t'(returned_count) - inflight_t'(drained_count) -
          inflight_t'(spare_taken);
    end
  end

  // free slot maps
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      pipe_taken[p] = issue && pick_pipe == p[0];
      pipe_returned[p] = {1'b0, withdrawn && grant_q.pipe == p[0]};
      for (int lane = 0; lane < NumPorts; lane++) begin
        if (slot_free_valid[lane] && slot_free[lane].pipe == p[0]) begin
          pipe_returned[p] = pipe_returned[p] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        free_map_q[p]   <= '1;
        free_count_q[p] <= free_count_t'(SlotsPerPipe);
      end
      last_pipe_q <= 1'b1;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int s = 0; s < SlotsPerPipe; s++) begin
          for (int lane = 0; lane < NumPorts; lane++) begin
            if (slot_free_valid[lane] && slot_free[lane].pipe == p[0] &&
                slot_free[lane].slot == slot_t'(s)) begin
              free_map_q[p][s] <= 1'b1;
            end
          end
          if (withdrawn && grant_q.pipe == p[0] && grant_q.slot == slot_t'(s)) begin
            free_map_q[p][s] <= 1'b1;
          end
          if (pipe_taken[p] && pick_slot == slot_t'(s)) free_map_q[p][s] <= 1'b0;
        end
        free_count_q[p] <= free_count_q[p] - free_count_t'(pipe_taken[p]) +
            free_count_t'(pipe_returned[p]);
      end
      if (issue) last_pipe_q <= pick_pipe;
    end
  end

  // registered grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      grant_q <= '0;
      grant_hot_q <= '0;
      grant_cost_q <= '0;
    end else if (load) begin
      grant_valid_q <= issue;
      if (issue) begin
        grant_cost_q <= pick_cost;
        grant_q.queue_id <= pick_queue;
        grant_hot_q <= pick;
        grant_q.pipe <= pick_pipe;
        grant_q.slot <= pick_slot;
      end
    end
  end

  assign grant_valid = grant_valid_q && !withdrawn;
  assign grant = grant_q;

  // every queue needs its kept slot
  if (NumQueues > TotalSlots) begin : g_queue_check
    $error("mrb_qsched: %0d queues exceed the %0d slots of both pipes", NumQueues, TotalSlots);
  end

`ifndef SYNTHESIS
  logic grant_held;
  logic [NumPorts-1:0][FreeCountWidth-1:0] free_ones;
  int unsigned idle_count;
  int unsigned free_total;

  assign grant_held = grant_valid && !grant_ready;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) free_ones[p] = FreeCountWidth'($countones(free_map_q[p]));
  end

  assign idle_count = $countones(idle);
  assign free_total = 32'(free_count_q[0]) + 32'(free_count_q[1]);

  mrb_qsched_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n) grant_held |=> grant_valid || withdrawn);
  mrb_qsched_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n) grant_held |=> $stable(grant));
  mrb_qsched_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> offer_valid[grant.queue_id]);
  mrb_qsched_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick));
  mrb_qsched_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (pick & ~eligible) == '0);
  mrb_qsched_slot_unique :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> free_map_q[pick_pipe][pick_slot]);
  mrb_qsched_slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> 32'(pick_slot) < SlotsPerPipe);
  mrb_qsched_inflight_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue |-> inflight_q[pick_queue] < cap[pick_queue]);
  mrb_qsched_take_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_take_valid |-> queue_producer[job_take_queue] != consumer_q[job_take_queue]);
  mrb_qsched_free_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    &slot_free_valid |-> slot_free[0].pipe != slot_free[1].pipe ||
        slot_free[0].slot != slot_free[1].slot);

  for (genvar p = 0; p < NumPorts; p++) begin : gen_free_checks
    mrb_qsched_free_in_use :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_free_valid[p] |-> !free_map_q[slot_free[p].pipe][slot_free[p].slot]);
    mrb_qsched_free_inflight :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_free_valid[p] |-> inflight_q[slot_free[p].queue_id] != '0);
    mrb_qsched_free_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_free_valid[p] |-> 32'(slot_free[p].slot) < SlotsPerPipe);
    mrb_qsched_free_count :
    assert property (@(posedge clk) disable iff (!rst_n) free_ones[p] == free_count_q[p]);
  end

  mrb_qsched_grant_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid_q |-> grant_hot_q == NumQueues'(1) << grant_q.queue_id);
  mrb_qsched_margin_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(margin_q) + idle_count == free_total);
  mrb_qsched_slots_kept :
  assert property (@(posedge clk) disable iff (!rst_n) free_total >= idle_count);
  mrb_qsched_grant_spare :
  assert property (@(posedge clk) disable iff (!rst_n) issue && !idle[pick_queue] |-> spare);
  mrb_qsched_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n) idle != '0 |-> slot_available);

  mrb_qsched_desc_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    (desc_seen & ~pending_last_q & ~desc_open_q) == '0);

  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue_checks
    mrb_qsched_inflight_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(inflight_q[q]) <= TotalSlots);
    mrb_qsched_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        deficit_q[q] <= MaxCredit && deficit_q[q] > -deficit_t'(1 << CostWidth));
    mrb_qsched_strict_priority :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue && eligible[q] && queue_cfg[q].priority_level > queue_cfg[pick_queue].priority_level
        |-> !credit[q] && level_stalled[queue_cfg[q].priority_level] &&
            wait_q[queue_cfg[q].priority_level] != WaitWidth'(WaitLimit));
    mrb_qsched_desc_take :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_take_valid && job_take_queue == queue_t'(q) |-> desc_open_q[q]);
  end
`endif

endmodule

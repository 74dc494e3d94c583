module tb_mrb_qsched #(
    parameter bit LevelWait = 1'b0
);
  import mrb_pkg::*;
  import mrb_fetch_pkg::*;

  localparam mrb_cfg_t Cfg = MrbDefaultCfg;
  localparam int NumQ = Cfg.num_queues;
  localparam int Slots = Cfg.slots_per_pipe;
  localparam int MaxCycles = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  queue_cfg_t [MaxQueues-1:0] queue_cfg;
  ring_idx_t [MaxQueues-1:0] queue_producer;
  ring_idx_t [MaxQueues-1:0] queue_consumer;
  logic [MaxQueues-1:0] queue_intake_hold;
  logic [MaxQueues-1:0] job_pending;
  logic job_take_valid;
  queue_t job_take_queue;
  logic [MaxQueues-1:0] offer_valid;
  bag_offer_t [MaxQueues-1:0] offer;
  logic grant_valid;
  dispatch_grant_t grant;
  logic grant_ready;
  logic [NumPorts-1:0] slot_free_valid;
  slot_free_t [NumPorts-1:0] slot_free;
  logic [NumPorts-1:0] aux_req_valid;
  aux_req_t [NumPorts-1:0] aux_req;
  logic [MaxQueues-1:0] queue_busy;

  mrb_qsched #(
      .Cfg(Cfg)
  ) dut (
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

  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;
  int seed = 1;

  // one generator shared by every process, so that +seed alone sets the run
  logic [31:0] rng_state = 32'h1234_5679;

  function automatic logic [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rnd_range(input int unsigned a, input int unsigned b = 0);
    int unsigned low;
    int unsigned high;
    low  = a < b ? a : b;
    high = a < b ? b : a;
    return low + rnd() % (high - low + 1);
  endfunction

  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // traffic settings, changed by the test phases
  int ready_pct = 30;
  int offer_gap_max = 0;
  int rows_min[MaxQueues];
  int rows_max[MaxQueues];
  int empty_pct[MaxQueues];
  int offer_pct[MaxQueues];
  int free_base = 10;
  int free_per_row = 2;
  int free_jitter = 40;
  int take_pct = 20;
  int bump_pct = 5;
  int offer_gap[MaxQueues];
  // consecutive decisions that refill a level instead of granting
  int idle_bound = 70;
  int hold_pct = 10;
  int withdraw_pct[MaxQueues];
  // slots of these queues return only when let go, as bags parked on a locked row
  bit keep_slots[MaxQueues];
  int n_withdrawn;
  bit stim_withdraw;
  dispatch_grant_t stim_withdraw_grant;
  bit traffic_on = 1'b0;

  // reference model of the scheduler's visible state
  int m_inflight[MaxQueues];
  bit m_reserved[NumPorts][MaxSlotsPerPipe];
  int m_free_count[NumPorts];
  bit m_last_pipe;
  ring_idx_t m_consumer[MaxQueues];
  logic [MaxQueues-1:0] m_pending;
  logic [MaxQueues-1:0] m_pending_last;
  logic [MaxQueues-1:0] m_desc_open;
  int m_wait[4];
  bit m_owned[NumPorts][MaxSlotsPerPipe];

  // decision snapshot from the previous edge
  bit s_valid;
  bit s_decide;
  logic [MaxQueues-1:0] s_eligible;
  logic [MaxQueues-1:0] s_waiting;
  int s_top;
  bit s_top_credit;
  int s_free_count[NumPorts];
  bit s_last_pipe;
  int s_inflight[MaxQueues];
  int s_cap[MaxQueues];
  bit s_freed[NumPorts][MaxSlotsPerPipe];
  dispatch_grant_t s_grant;
  queue_cfg_t [MaxQueues-1:0] queue_cfg_q;
  bit s_grant_valid;
  int idle_run;

  // measurements
  longint rows_granted[MaxQueues];
  longint bags_granted[MaxQueues];
  int n_grants;
  int n_idle_decisions;
  int n_wait_decisions;
  int max_inflight_seen[MaxQueues];

  // pending slot returns
  typedef struct {
    int pipe;
    int slot;
    int queue;
    int due;
  } pending_free_t;
  pending_free_t frees[$];

  task automatic model_reset();
    for (int q = 0; q < MaxQueues; q++) begin
      m_inflight[q] = 0;
      m_consumer[q] = '0;
    end
    m_pending = '0;
    m_pending_last = '0;
    m_desc_open = '0;
    foreach (m_wait[l]) m_wait[l] = 0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int s = 0; s < MaxSlotsPerPipe; s++) begin
        m_reserved[p][s] = 1'b0;
        m_owned[p][s] = 1'b0;
      end
      m_free_count[p] = Slots;
    end
    m_last_pipe = 1'b1;
    s_valid = 1'b0;
    idle_run = 0;
    frees.delete();
  endtask

  function automatic int cap_of(input int q);
    return queue_cfg[q].slot_cap == 0 ? int'(Cfg.queue_slot_cap) : int'(queue_cfg[q].slot_cap);
  endfunction

  function automatic int offer_cost(input int q);
    return offer[q].rows == 0 ? 1 : int'(offer[q].rows);
  endfunction

  // checks and model updates on every rising edge
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (grant_valid) fail("grant in reset");
      model_reset();
    end else begin
      bit new_grant;
      bit any_free;
      bit withdrawn;
      bit hidden;

      logic [MaxQueues-1:0] pending_now;
      logic [MaxQueues-1:0] pending_last_now;
      pending_now = m_pending;
      pending_last_now = m_pending_last;
      m_pending_last = m_pending;

      // consumer indices, and pending jobs registered against the consumer after the take and
      // masked by the present hold
      for (int q = 0; q < MaxQueues; q++) begin
        if (queue_consumer[q] != m_consumer[q]) fail($sformatf("consumer[%0d]", q));
        if (job_pending[q] != (m_pending[q] && !queue_intake_hold[q]))
          fail($sformatf("job_pending[%0d]", q));
      end
      if (job_take_valid) m_consumer[job_take_queue] = m_consumer[job_take_queue] + 1'b1;
      for (int q = 0; q < MaxQueues; q++) begin
        m_pending[q] = q < NumQ && queue_cfg[q].enable && !queue_intake_hold[q] &&
            queue_producer[q] != m_consumer[q];
      end

      // a grant not yet taken holds still, unless its offer was withdrawn
      new_grant = 1'b0;
      // A grant withdrawn in its first cycle was never seen here, but it moved the pipe
      // choice and holds its slot through this cycle's decision.
      withdrawn = stim_withdraw;
      hidden = withdrawn && !(s_valid && !s_decide);
      if (withdrawn && !hidden && s_grant != stim_withdraw_grant) fail("withdrawn grant mismatch");
      if (withdrawn) begin
        if (grant_valid) fail("grant kept after its offer was withdrawn");
        n_withdrawn++;
      end else if (s_valid && !s_decide) begin
        if (!grant_valid || grant != s_grant) fail("grant changed before it was taken");
      end else if (s_valid && s_decide) begin
        new_grant = grant_valid;
        if (!grant_valid && s_top >= 0) begin
          if (s_top_credit) fail($sformatf("no grant while level %0d held credit", s_top));
          idle_run++;
          n_idle_decisions++;
          if (idle_run > idle_bound) fail($sformatf("%0d decisions without a grant", idle_run));
        end else if (!grant_valid && s_eligible != '0) begin
          n_wait_decisions++;
        end
      end

      // a new grant against the state it was decided on
      if (new_grant) begin
        int q;
        int p;
        int s;
        int expect_pipe;
        q = int'(grant.queue_id);
        p = int'(grant.pipe);
        s = int'(grant.slot);
        idle_run = 0;
        n_grants++;
        if (!s_eligible[q]) begin
          fail($sformatf("grant to queue %0d, which was not eligible (%b)", q, s_eligible));
        end else if (int'(queue_cfg_q[q].priority_level) != s_top || !s_top_credit) begin
          fail($sformatf(
               "grant to queue %0d at level %0d, expected level %0d%s",
               q,
               queue_cfg_q[q].priority_level,
               s_top,
               s_top_credit ? "" : " to refill"
               ));
        end
        if (s_inflight[q] >= s_cap[q]) fail($sformatf("queue %0d over its cap", q));
        expect_pipe = s_free_count[1] > s_free_count[0] ? 1 :
            s_free_count[0] > s_free_count[1] ? 0 : int'(!s_last_pipe);
        if (p != expect_pipe) begin
          fail($sformatf(
               "pipe %0d chosen with free counts %0d/%0d", p, s_free_count[0], s_free_count[1]));
        end
        if (s >= Slots || m_reserved[p][s] || s_freed[p][s]) begin
          fail($sformatf("slot %0d.%0d granted while in use", p, s));
        end
        m_reserved[p][s] = 1'b1;
        m_free_count[p]--;
        m_inflight[q]++;
        m_last_pipe = p[0];
        if (m_inflight[q] > max_inflight_seen[q]) max_inflight_seen[q] = m_inflight[q];
      end

      // decision inputs seen at this edge
      s_free_count = m_free_count;
      if (hidden) begin
        s_free_count[stim_withdraw_grant.pipe]--;
        m_last_pipe = stim_withdraw_grant.pipe;
      end
      any_free = s_free_count[0] > 0 || s_free_count[1] > 0;
      s_eligible = '0;
      s_top = -1;

      // One slot is kept for each queue with no bag in flight. A queue with bags in flight may
      // take a slot only while more are free than other queues have none in flight.
      begin
        int idle_queues;
        idle_queues = 0;
        for (int q = 0; q < NumQ; q++) begin
          s_inflight[q] = m_inflight[q] + int'(hidden && int'(stim_withdraw_grant.queue_id) == q);
          if (s_inflight[q] == 0) idle_queues++;
        end
        if (s_free_count[0] + s_free_count[1] < idle_queues) begin
          fail($sformatf(
               "%0d slots free for %0d queues with none in flight",
               s_free_count[0] + s_free_count[1],
               idle_queues
               ));
        end
        for (int q = 0; q < NumQ; q++) begin
          bit allowed;
          allowed = s_free_count[0] + s_free_count[1] > idle_queues;
          if (s_inflight[q] == 0) allowed = any_free;
          s_cap[q] = cap_of(q);
          s_waiting[q] = offer_valid[q] && queue_cfg[q].enable && !queue_cfg[q].pause &&
              m_inflight[q] < s_cap[q] && !(grant_valid && int'(grant.queue_id) == q);
          s_eligible[q] = s_waiting[q] && allowed;
        end
      end

      // Levels in priority order. A level is served when an eligible queue of it holds credit,
      // or refilled when none does and no queue of it in credit with work left is waited for,
      // or the wait has lasted 64 cycles. A waiting level is passed over. The wait is counted in
      // cycles while the level has a queue with its bag formed and none eligible in credit, also
      // while every slot is in use.
      begin
        bit level_eligible[4];
        bit level_credit  [4];
        bit level_blocked [4];
        bit level_waiting [4];
        bit load;
        foreach (level_eligible[l]) begin
          level_eligible[l] = 1'b0;
          level_credit[l]   = 1'b0;
          level_blocked[l]  = 1'b0;
          level_waiting[l]  = 1'b0;
        end
        for (int q = 0; q < NumQ; q++) begin
          int l;
          bit in_credit;
          l = int'(queue_cfg[q].priority_level);
          in_credit = credit_of(q) > 0;
          if (s_eligible[q]) begin
            level_eligible[l] = 1'b1;
            if (in_credit) level_credit[l] = 1'b1;
          end
          if (s_waiting[q]) level_waiting[l] = 1'b1;
          if (queue_cfg[q].enable && !queue_cfg[q].pause && in_credit && s_inflight[q] < s_cap[q] &&
              (offer_valid[q] || pending_now[q] || s_inflight[q] != 0)) begin
            level_blocked[l] = 1'b1;
          end
        end
        s_top_credit = 1'b0;
        for (int l = 3; l >= 0 && s_top < 0; l--) begin
          if (level_credit[l] || level_eligible[l] && (!level_blocked[l] || m_wait[l] == 64)) begin
            s_top = l;
            s_top_credit = level_credit[l];
          end
        end
        load = !grant_valid || grant_ready;
        for (int l = 0; l < 4; l++) begin
          if (!(level_waiting[l] && !level_credit[l] && level_blocked[l]) ||
              load && s_top == l && !s_top_credit) begin
            m_wait[l] = 0;
          end else if (m_wait[l] < 64) begin
            m_wait[l]++;
          end
        end
      end

      // busy while a job is pending now or a cycle ago, a descriptor read is open or a bag is in
      // flight
      for (int q = 0; q < NumQ; q++) begin
        bit busy;
        busy = pending_now[q] || pending_last_now[q] || m_desc_open[q] || s_inflight[q] != 0;
        if (queue_busy[q] !== busy) fail($sformatf("queue_busy[%0d] is %b", q, queue_busy[q]));
      end
      for (int p = 0; p < NumPorts; p++) begin
        aux_tag_t tag;
        tag = aux_tag_t'(aux_req[p].tag);
        if (aux_req_valid[p] && tag.kind == TagDesc)
          m_desc_open[tag.payload[QueueWidth-1:0]] = 1'b1;
      end
      if (job_take_valid) begin
        if (!m_desc_open[job_take_queue]) fail("take without a descriptor read");
        m_desc_open[job_take_queue] = 1'b0;
      end
      s_last_pipe = m_last_pipe;

      // the slot of a withdrawn grant returns after the decision of this cycle
      if (withdrawn && !hidden) begin
        m_reserved[s_grant.pipe][s_grant.slot] = 1'b0;
        m_free_count[s_grant.pipe]++;
        m_inflight[s_grant.queue_id]--;
      end
      s_decide = !grant_valid || grant_ready;
      s_grant = grant;
      s_grant_valid = grant_valid;
      s_valid = 1'b1;
      queue_cfg_q = queue_cfg;

      // slot returns
      for (int p = 0; p < NumPorts; p++) begin
        for (int s = 0; s < MaxSlotsPerPipe; s++) s_freed[p][s] = 1'b0;
      end
      for (int lane = 0; lane < NumPorts; lane++) begin
        if (slot_free_valid[lane]) begin
          int p;
          int s;
          int q;
          p = int'(slot_free[lane].pipe);
          s = int'(slot_free[lane].slot);
          q = int'(slot_free[lane].queue_id);
          m_reserved[p][s] = 1'b0;
          m_free_count[p]++;
          m_inflight[q]--;
          s_freed[p][s] = 1'b1;
        end
      end

      // a grant taken by the fetch side
      if (grant_valid && grant_ready) begin
        int q;
        q = int'(grant.queue_id);
        if (!offer_valid[q]) fail($sformatf("grant to queue %0d, which offered nothing", q));
        if (m_owned[grant.pipe][grant.slot]) fail("slot handed out twice");
        m_owned[grant.pipe][grant.slot] = 1'b1;
        rows_granted[q] += longint'(offer_cost(q));
        bags_granted[q]++;
      end
    end
  end

  // fetch and out side stimulus, driven on the falling edge
  typedef enum int {
    DescNone,
    DescChosen,
    DescOnPort,
    DescInFlight,
    DescReturned
  } desc_state_e;

  desc_state_e desc_state[MaxQueues];
  bit choose_reads = 1'b1;
  int desc_time[MaxQueues];
  int port_owner[NumPorts];
  int take_now;
  int next_offer[MaxQueues];
  bit taken_last;
  dispatch_grant_t taken_grant;
  int taken_rows;

  typedef logic [SeqWidth:0] rows_t;

  function automatic rows_t draw_rows(input int q);
    if (rnd_range(99) < empty_pct[q]) return '0;
    return rows_t'(rnd_range(rows_min[q], rows_max[q]));
  endfunction

  always @(negedge clk) begin
    stim_withdraw = 1'b0;
    if (!rst_n) begin
      offer_valid <= '0;
      grant_ready <= 1'b0;
      slot_free_valid <= '0;
      job_take_valid <= 1'b0;
      aux_req_valid <= '0;
      for (int q = 0; q < MaxQueues; q++) begin
        next_offer[q] = 0;
        desc_state[q] = DescNone;
      end
      for (int p = 0; p < NumPorts; p++) port_owner[p] = -1;
    end else if (traffic_on) begin
      logic [MaxQueues-1:0] offers;
      offers = offer_valid;

      // the bag taken at the last edge leaves its offer
      if (taken_last) begin
        int q;
        int due;
        q = int'(taken_grant.queue_id);
        offers[q] = 1'b0;
        next_offer[q] = cycle + offer_gap[q] + rnd_range(offer_gap_max);
        due = cycle + free_base + free_per_row * taken_rows + int'(rnd_range(free_jitter));
        if (keep_slots[q]) due = MaxCycles;
        frees.push_back('{int'(taken_grant.pipe), int'(taken_grant.slot), q, due});
      end
      // a job that stops withdraws its offer, granted or not
      for (int q = 0; q < MaxQueues; q++) begin
        if (offers[q] && withdraw_pct[q] != 0 &&
            (grant_valid && int'(grant.queue_id) == q ? rnd_range(
                99
            ) < withdraw_pct[q] : rnd_range(
                999
            ) < withdraw_pct[q])) begin
          offers[q] = 1'b0;
          if (grant_valid && int'(grant.queue_id) == q) begin
            stim_withdraw = 1'b1;
            stim_withdraw_grant = grant;
          end
          next_offer[q] = cycle + 1 + rnd_range(offer_gap_max);
        end
      end
      for (int q = 0; q < MaxQueues; q++) begin
        if (!offers[q] && cycle >= next_offer[q] && rnd_range(99) < offer_pct[q]) begin
          offers[q] = 1'b1;
          offer[q].rows <= draw_rows(q);
        end
      end
      offer_valid <= offers;
      grant_ready <= rnd_range(99) < ready_pct;
      for (int q = 0; q < MaxQueues; q++) queue_intake_hold[q] <= rnd_range(99) < hold_pct;

      // at most one return per pipe, any due slot
      slot_free_valid <= '0;
      for (int p = 0; p < NumPorts; p++) begin
        int pick;
        pick = -1;
        foreach (frees[i]) begin
          if (frees[i].pipe == p && frees[i].due <= cycle && (pick < 0 || rnd_range(1) == 0)) begin
            pick = i;
          end
        end
        if (pick >= 0) begin
          slot_free_valid[p] <= 1'b1;
          slot_free[p].pipe <= p[0];
          slot_free[p].slot <= slot_t'(frees[pick].slot);
          slot_free[p].queue_id <= queue_t'(frees[pick].queue);
          m_owned[p][frees[pick].slot] = 1'b0;
          frees.delete(pick);
        end
      end

      // Descriptor reads of queue q use port q mod 2. A read is chosen while the queue shows a
      // pending job, reaches the port a cycle later as the fetch unit's does, and is taken after
      // its return, also when the queue was disabled meanwhile.
      job_take_valid <= 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        if (port_owner[p] >= 0 && desc_state[port_owner[p]] == DescOnPort &&
            cycle >= desc_time[port_owner[p]]) begin
          desc_state[port_owner[p]] = DescInFlight;
          desc_time[port_owner[p]] = cycle + rnd_range(5, 60);
          port_owner[p] = -1;
        end
      end
      for (int q = 0; q < NumQ; q++) begin
        if (desc_state[q] == DescChosen) begin
          desc_state[q] = DescOnPort;
          desc_time[q]  = cycle + rnd_range(3);
        end else if (desc_state[q] == DescInFlight && cycle >= desc_time[q]) begin
          desc_state[q] = DescReturned;
        end
      end
      take_now = -1;
      begin
        int first;
        first = rnd_range(NumQ - 1);
        for (int i = 0; i < NumQ; i++) begin
          int q;
          q = (first + i) % NumQ;
          if (desc_state[q] == DescReturned && rnd_range(99) < 4 * take_pct) begin
            job_take_valid <= 1'b1;
            job_take_queue <= queue_t'(q);
            desc_state[q] = DescNone;
            take_now = q;
            break;
          end
        end
      end
      for (int q = 0; q < NumQ; q++) begin
        if (choose_reads && desc_state[q] == DescNone && job_pending[q] &&
            port_owner[q%NumPorts] < 0 && take_now != q && rnd_range(
                99
            ) < take_pct) begin
          desc_state[q] = DescChosen;
          port_owner[q%NumPorts] = q;
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        aux_req_valid[p] <= port_owner[p] >= 0 && desc_state[port_owner[p]] == DescOnPort;
        aux_req[p].tag <= port_owner[p] >= 0 ? job_tag(
            TagDesc, 1'b0, queue_t'(port_owner[p])
        ) : job_tag(
            TagOffset, 1'b0, '0
        );
        aux_req[p].addr <= AddrWidth'(rnd());
        aux_req[p].beats <= 3'd2;
      end
      if (rnd_range(99) < bump_pct) begin
        int q;
        q = rnd_range(NumQ - 1);
        queue_producer[q] <= queue_producer[q] + ring_idx_t'(rnd_range(3));
      end
    end
  end

  // the grant handshake seen by the stimulus
  always @(posedge clk) begin
    taken_last  <= rst_n && grant_valid && grant_ready;
    taken_grant <= grant;
    taken_rows  <= grant_valid ? int'(offer[grant.queue_id].rows) : 0;
  end

  // Credit after a refill is read from the scheduler's state, because no port shows it. The
  // limit is taken from the weight at the refill edge, so it holds across a reweight.
  int refill_limit[MaxQueues];
  int refill_from[MaxQueues];
  bit refill_seen[MaxQueues];
  int n_refills;
  int n_refill_in_credit[MaxQueues];
  int n_refill_above_quantum[MaxQueues];
  int n_refill_refund;

  function automatic int credit_of(input int q);
    return int'($signed(dut.deficit_q[q]));
  endfunction

  function automatic int quantum_of(input int q);
    return 32 * (queue_cfg[q].weight == '0 ? 1 : int'(queue_cfg[q].weight));
  endfunction

  always @(posedge clk) begin
    for (int q = 0; q < NumQ; q++) begin
      int held;
      held = credit_of(q);
      if (rst_n && refill_seen[q] && held > refill_limit[q]) begin
        fail($sformatf(
             "queue %0d holds %0d rows after a refill from %0d, limit %0d",
             q,
             held,
             refill_from[q],
             refill_limit[q]
             ));
      end
      refill_seen[q] = 1'b0;
    end
    if (rst_n && dut.refill) begin
      n_refills++;
      if ((dut.refund & dut.top_members) != '0) n_refill_refund++;
      for (int q = 0; q < NumQ; q++) begin
        if (dut.top_members[q]) begin
          refill_seen[q]  = 1'b1;
          refill_from[q]  = credit_of(q);
          refill_limit[q] = dut.backlog[q] ? 2 * quantum_of(q) : quantum_of(q);
          if (credit_of(q) > 0) n_refill_in_credit[q]++;
          if (!dut.backlog[q] && credit_of(q) > quantum_of(q)) begin
            n_refill_above_quantum[q]++;
          end
        end
      end
    end
  end

  // configuration helpers
  task automatic set_queue(input int q, input bit enable, input bit pause, input int level,
                           input int weight, input int cap);
    queue_cfg[q].enable = enable;
    queue_cfg[q].pause = pause;
    queue_cfg[q].priority_level = 2'(level);
    queue_cfg[q].weight = 8'(weight);
    queue_cfg[q].slot_cap = 8'(cap);
  endtask

  task automatic all_off();
    for (int q = 0; q < MaxQueues; q++) begin
      set_queue(q, 1'b0, 1'b0, 0, 1, 0);
      offer_pct[q] = 0;
    end
  endtask

  task automatic clear_stats();
    for (int q = 0; q < MaxQueues; q++) begin
      rows_granted[q] = 0;
      bags_granted[q] = 0;
      max_inflight_seen[q] = 0;
    end
  endtask

  task automatic traffic(input int queue_mask, input int lo, input int hi, input int empty);
    for (int q = 0; q < MaxQueues; q++) begin
      if (queue_mask[q]) begin
        rows_min[q]  = lo;
        rows_max[q]  = hi;
        empty_pct[q] = empty;
        offer_pct[q] = 100;
      end
    end
  endtask

  // rows per unit weight of the listed queues must agree within the tolerance
  task automatic check_shares(input string name, input int queues[$], input int weights[$],
                              input real tolerance);
    real   per_weight[$];
    real   low;
    real   high;
    string line;
    line = "";
    foreach (queues[i]) begin
      per_weight.push_back(real'(rows_granted[queues[i]]) / real'(weights[i]));
      line = {line, $sformatf(" q%0d:%0d", queues[i], rows_granted[queues[i]])};
    end
    low  = per_weight[0];
    high = per_weight[0];
    foreach (per_weight[i]) begin
      if (per_weight[i] < low) low = per_weight[i];
      if (per_weight[i] > high) high = per_weight[i];
    end
    $display("%s rows%s, spread %.1f%%", name, line, 100.0 * (high - low) / high);
    if (high == 0.0 || (high - low) > tolerance * high) begin
      fail($sformatf("%s: rows per weight differ by more than %.0f%%", name, 100.0 * tolerance));
    end
  endtask

  task automatic run(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic run_until_credit(input int q, input int above);
    for (int waited = 0; waited < 5000; waited++) begin
      if (credit_of(q) > above) return;
      run(1);
    end
    fail($sformatf("queue %0d never held %0d rows", q, above));
  endtask

  task automatic clear_refills();
    n_refills = 0;
    n_refill_refund = 0;
    for (int q = 0; q < MaxQueues; q++) begin
      n_refill_in_credit[q] = 0;
      n_refill_above_quantum[q] = 0;
    end
  endtask

  // rows of each queue against the fairness bound of the interface, in charged rows
  task automatic check_bound(input string name, input int queues[$], input int largest[$]);
    real total_rows;
    real total_weight;
    real weighted_largest;
    total_rows = 0.0;
    total_weight = 0.0;
    weighted_largest = 0.0;
    foreach (queues[i]) begin
      total_rows += real'(rows_granted[queues[i]]);
      total_weight += real'(quantum_of(queues[i]));
    end
    foreach (queues[i]) weighted_largest += real'(largest[i]);
    foreach (queues[i]) begin
      real share;
      real bound;
      real deviation;
      share = real'(quantum_of(queues[i])) / total_weight;
      bound = 3.0 * real'(quantum_of(queues[i])) + real'(largest[i]) + share * weighted_largest;
      deviation = real'(rows_granted[queues[i]]) - share * total_rows;
      $display("%s q%0d rows %0d, deviation %.0f, bound %.0f", name, queues[i],
               rows_granted[queues[i]], deviation, bound);
      if (deviation >= bound || -deviation >= bound) begin
        fail($sformatf("%s: queue %0d is %.0f rows from its share", name, queues[i], deviation));
      end
    end
  endtask

  localparam string BenchName = LevelWait ? "tb_mrb_qsched_wait" : "tb_mrb_qsched";

  // watchdog
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $display("FAIL tb_mrb_qsched: watchdog expired");
    $fatal(1);
  end

  // every offer taken at once, returns after a fixed time
  function automatic bit reads_open();
    for (int q = 0; q < NumQ; q++) if (desc_state[q] != DescNone) return 1'b1;
    return 1'b0;
  endfunction

  // Open descriptor reads are taken first, because a directed case may move a producer back to
  // its consumer, and a read left open would be taken later from an empty ring.
  task automatic directed_traffic();
    all_off();
    free_base = 10;
    free_per_row = 2;
    ready_pct = 100;
    hold_pct = 0;
    bump_pct = 0;
    choose_reads = 1'b0;
    take_pct = 25;
    for (int waited = 0; waited < 5000 && reads_open(); waited++) run(1);
    if (reads_open()) fail("descriptor reads still open after 5,000 cycles");
    choose_reads = 1'b1;
    take_pct = 0;
  endtask

  // Queue 15 keeps every slot it takes, as bags parked on a locked row do. It must stop at the
  // slots not kept for the other queues, and queue 14 at its level, out of credit beside queue 15
  // in credit, must still get bags and refills. Queue 7, enabled meanwhile, takes its kept slot.
  // The queues are ones whose shares the later cases do not check, because queue 15 leaves with
  // a large credit.
  task automatic kept_slots_case();
    int expected_peak;
    expected_peak = 2 * Slots - (NumQ - 1);
    directed_traffic();
    free_jitter = 4;
    set_queue(15, 1'b1, 1'b0, 2, 255, 0);
    set_queue(14, 1'b1, 1'b0, 2, 1, 0);
    keep_slots[15] = 1'b1;
    traffic(32'h8000, 2, 2, 0);
    clear_stats();
    run(1000);
    $display("kept slots: queue 15 holds %0d, expected %0d", m_inflight[15], expected_peak);
    if (max_inflight_seen[15] != expected_peak || m_inflight[15] != expected_peak) begin
      fail($sformatf(
           "queue 15 peaked at %0d slots, %0d expected", max_inflight_seen[15], expected_peak));
    end

    traffic(32'h4000, 2, 2, 0);
    clear_stats();
    run(5000);
    $display("kept slots: queue 14 bags %0d, queue 15 bags %0d", bags_granted[14],
             bags_granted[15]);
    if (bags_granted[14] < 100) fail("queue 14 starved beside a queue holding its slots");
    if (bags_granted[15] != 0) fail("queue 15 took a slot kept for another queue");

    set_queue(7, 1'b1, 1'b0, 1, 1, 0);
    keep_slots[7] = 1'b1;
    traffic(32'h80, 2, 2, 0);
    clear_stats();
    run(2000);
    $display("kept slots: enabled queue 7 holds %0d, queue 14 bags %0d", m_inflight[7],
             bags_granted[14]);
    if (max_inflight_seen[7] != 1) fail("queue 7 did not get exactly its kept slot");
    if (bags_granted[14] < 40) fail("queue 14 starved beside two queues holding their slots");

    // let the held slots go
    keep_slots[15] = 1'b0;
    keep_slots[7]  = 1'b0;
    foreach (frees[i]) if (frees[i].due > cycle) frees[i].due = cycle;
    clear_stats();
    run(3000);
    $display("kept slots released: bags q7:%0d q15:%0d", bags_granted[7], bags_granted[15]);
    if (bags_granted[7] == 0 || bags_granted[15] == 0) fail("no bags after the slots returned");

    all_off();
    run(500);
    ready_pct = 30;
    hold_pct = 10;
    take_pct = 20;
    bump_pct = 5;
    free_jitter = 40;
  endtask

  task automatic main_cases();
    kept_slots_case();

    // equal weights, different bag sizes
    for (int q = 0; q < 4; q++) set_queue(q, 1'b1, 1'b0, 2, 1, 0);
    rows_min[0]  = 1;
    rows_max[0]  = 8;
    rows_min[1]  = 16;
    rows_max[1]  = 64;
    rows_min[2]  = 0;
    rows_max[2]  = 32;
    empty_pct[2] = 20;
    rows_min[3]  = 32;
    rows_max[3]  = 64;
    for (int q = 0; q < 4; q++) offer_pct[q] = 100;
    run(2000);
    clear_stats();
    run(30000);
    check_shares("equal weights", '{0, 1, 2, 3}, '{1, 1, 1, 1}, 0.10);

    // weights 1, 2, 4, 8 on the same bags
    set_queue(0, 1'b1, 1'b0, 2, 1, 0);
    set_queue(1, 1'b1, 1'b0, 2, 2, 0);
    set_queue(2, 1'b1, 1'b0, 2, 4, 0);
    set_queue(3, 1'b1, 1'b0, 2, 8, 0);
    traffic(32'hf, 8, 48, 0);
    run(2000);
    clear_stats();
    run(40000);
    check_shares("weights 1:2:4:8", '{0, 1, 2, 3}, '{1, 2, 4, 8}, 0.10);

    // weight 0 counts as 1
    set_queue(0, 1'b1, 1'b0, 2, 0, 0);
    set_queue(1, 1'b1, 1'b0, 2, 1, 0);
    set_queue(2, 1'b0, 1'b0, 2, 1, 0);
    set_queue(3, 1'b0, 1'b0, 2, 1, 0);
    run(2000);
    clear_stats();
    run(20000);
    check_shares("weight 0 and 1", '{0, 1}, '{1, 1}, 0.10);

    // pause, resume and reweight one queue while two others run
    all_off();
    for (int q = 4; q < 7; q++) set_queue(q, 1'b1, 1'b0, 1, 2, 0);
    traffic(32'h70, 4, 40, 5);
    run(2000);
    clear_stats();
    for (int i = 0; i < 40; i++) begin
      run(rnd_range(200, 900));
      case (rnd_range(
          3
      ))
        0: queue_cfg[6].pause = !queue_cfg[6].pause;
        1: queue_cfg[6].weight = 8'(rnd_range(1, 16));
        2: queue_cfg[6].slot_cap = 8'(rnd_range(0, 6));
        default: queue_cfg[6].enable = !queue_cfg[6].enable;
      endcase
    end
    check_shares("beside a changing queue", '{4, 5}, '{1, 1}, 0.10);

    // reweight mid-run, then measure the new ratio
    set_queue(6, 1'b0, 1'b0, 1, 1, 0);
    queue_cfg[5].weight = 8'd6;
    run(3000);
    clear_stats();
    run(30000);
    check_shares("reweighted 2:6", '{4, 5}, '{2, 6}, 0.10);

    // weights 1:2:4:8 when slots are scarce and offers come with gaps, as at the top level
    all_off();
    for (int q = 0; q < 4; q++) set_queue(q, 1'b1, 1'b0, 2, 1 << q, 0);
    traffic(32'hf, 16, 48, 0);
    offer_gap_max = 40;
    free_base = 300;
    free_per_row = 4;
    run(3000);
    clear_stats();
    run(60000);
    check_shares("weights 1:2:4:8 with offer gaps", '{0, 1, 2, 3}, '{1, 2, 4, 8}, 0.15);
    offer_gap_max = 0;
    free_base = 10;
    free_per_row = 2;

    // withdrawn grants give their charge back
    all_off();
    set_queue(12, 1'b1, 1'b0, 1, 1, 0);
    set_queue(13, 1'b1, 1'b0, 1, 1, 0);
    traffic(32'h3000, 16, 32, 0);
    withdraw_pct[12] = 50;
    ready_pct = 20;
    run(2000);
    clear_stats();
    n_withdrawn = 0;
    clear_refills();
    run(40000);
    $display("withdrawn grants %0d, of them returned in a refill %0d", n_withdrawn,
             n_refill_refund);
    if (n_withdrawn < 100) fail("too few withdrawn grants");
    if (n_refill_refund == 0) fail("no grant was withdrawn in a refill cycle");
    check_shares("beside a withdrawing queue", '{12, 13}, '{1, 1}, 0.15);
    withdraw_pct[12] = 0;
    ready_pct = 30;

    // strict priority: level 3 with a small cap, levels 2 and 0 below it
    all_off();
    set_queue(8, 1'b1, 1'b0, 3, 1, 3);
    set_queue(9, 1'b1, 1'b0, 2, 1, 0);
    set_queue(10, 1'b1, 1'b0, 2, 1, 0);
    set_queue(11, 1'b1, 1'b0, 0, 1, 0);
    traffic(32'hf00, 8, 40, 0);
    free_base = 200;
    clear_stats();
    run(20000);
    $display("priority bags q8:%0d q9:%0d q10:%0d q11:%0d, q8 peak in flight %0d", bags_granted[8],
             bags_granted[9], bags_granted[10], bags_granted[11], max_inflight_seen[8]);
    if (max_inflight_seen[8] != 3) fail("level 3 queue did not run at its cap");
    if (bags_granted[9] == 0) fail("level 2 starved while level 3 was at its cap");
    check_shares("level 2 pair", '{9, 10}, '{1, 1}, 0.10);

    // slots run out: every queue capped, returns slow
    all_off();
    free_base = 400;
    free_per_row = 4;
    ready_pct = 90;
    for (int q = 0; q < NumQ; q++) set_queue(q, 1'b1, 1'b0, q % 4, 1 + q, q % 3 == 0 ? 0 : 4 + q);
    traffic(32'hffff, 1, 64, 5);
    run(2);
    clear_stats();
    run(20000);
    for (int q = 0; q < NumQ; q++) begin
      if (queue_cfg[q].slot_cap != 0 && max_inflight_seen[q] > int'(queue_cfg[q].slot_cap)) begin
        fail($sformatf(
             "queue %0d peaked at %0d over cap %0d", q, max_inflight_seen[q], queue_cfg[q].slot_cap
             ));
      end
    end

    // a paused queue that holds credit and a formed bag does not hold back the refill
    directed_traffic();
    set_queue(0, 1'b1, 1'b0, 3, 1, 0);
    set_queue(1, 1'b1, 1'b0, 3, 1, 0);
    traffic(32'h3, 1, 1, 0);
    run(300);
    run_until_credit(0, 0);
    begin
      int paused_credit;
      queue_cfg[0].pause = 1'b1;
      paused_credit = credit_of(0);
      idle_bound = 2;
      clear_stats();
      clear_refills();
      run(400);
      $display("paused in credit: q1 bags %0d, refills %0d, q0 credit %0d", bags_granted[1],
               n_refills, paused_credit);
      if (credit_of(0) != paused_credit) fail("the credit of a paused queue changed");
      if (n_refills < 4) fail("too few refills beside the paused queue");
      if (bags_granted[1] < 150) fail("queue beside a paused queue slowed down");
    end
    queue_cfg[0].pause = 1'b0;

    // the same with the queue in credit held at its cap
    queue_cfg[0].slot_cap = 8'd1;
    free_base = 150;
    run(500);
    clear_stats();
    clear_refills();
    run(2000);
    $display("capped in credit: q0 bags %0d, q1 bags %0d, refills past q0 in credit %0d",
             bags_granted[0], bags_granted[1], n_refill_in_credit[0]);
    if (n_refill_in_credit[0] < 5) fail("the level was not refilled past a capped queue in credit");
    if (bags_granted[1] < 800) fail("queue beside a capped queue slowed down");

    // a queue whose work runs out with more than a quantum keeps one quantum through a refill
    run_until_credit(0, 32);
    offer_pct[0] = 0;
    withdraw_pct[0] = 1000;
    queue_producer[0] = queue_consumer[0];
    clear_refills();
    run(1000);
    withdraw_pct[0] = 0;
    $display("left without work: refills that lowered q0 %0d", n_refill_above_quantum[0]);
    if (n_refill_above_quantum[0] == 0) fail("no refill of a queue without work above its quantum");
    idle_bound = 70;

    // charges of 131,071 rows beside 32-row bags
    all_off();
    free_base = 10;
    free_per_row = 0;
    set_queue(0, 1'b1, 1'b0, 3, 1, 0);
    set_queue(1, 1'b1, 1'b0, 3, 1, 0);
    traffic(32'h1, 131071, 131071, 0);
    traffic(32'h2, 32, 32, 0);
    run(2000);
    clear_stats();
    run(150000);
    if (bags_granted[0] < 4) fail("too few bags of 131,071 rows");
    check_bound("largest charge", '{0, 1}, '{131071, 32});


    idle_bound = 70;
    hold_pct = 10;
    take_pct = 20;
    bump_pct = 5;

    // random configuration and traffic, large bags, reset in the middle
    free_base = 10;
    free_per_row = 1;
    idle_bound = 5000;
    offer_gap_max = 6;
    for (int r = 0; r < 6; r++) begin
      int reset_at;
      longint grants_before;
      reset_at = rnd_range(3000, 12000);
      for (int c = 0; c < reset_at; c += 50) begin
        int q;
        q = rnd_range(NumQ - 1);
        set_queue(q, rnd_range(9) != 0, rnd_range(5) == 0, rnd_range(3), rnd_range(255), rnd_range(3
                  ) == 0 ? rnd_range(1, 8) : 0);
        offer_pct[q] = rnd_range(100);
        rows_min[q] = 0;
        rows_max[q] = rnd_range(19) == 0 ? 65535 : rnd_range(1, 200);
        empty_pct[q] = rnd_range(20);
        withdraw_pct[q] = rnd_range(3) == 0 ? rnd_range(1, 30) : 0;
        ready_pct = rnd_range(10, 100);
        free_jitter = rnd_range(1, 300);
        run(50);
      end
      #2;
      rst_n <= 1'b0;
      traffic_on = 1'b0;
      for (int q = 0; q < MaxQueues; q++) offer[q] = '0;
      run(rnd_range(1, 4));

      // An offer and a pending job in the first cycle after reset. No job can be taken then,
      // because a take needs a descriptor read requested after reset.
      #1;
      grants_before = bags_granted[0];
      rst_n = 1'b1;
      queue_cfg[0].enable = 1'b1;
      queue_cfg[0].pause = 1'b0;
      queue_cfg[0].slot_cap = 8'd0;
      offer_valid[0] = 1'b1;
      offer[0].rows = 17'd5;
      queue_producer[0] = 16'd3;
      grant_ready = 1'b1;
      @(negedge clk);
      run(2);
      if (bags_granted[0] == grants_before) fail("no grant after reset");
      traffic_on = 1'b1;
    end
  endtask

  task automatic level_wait_case();
    // a lower level is served while a level waits for a queue in credit between two offers
    directed_traffic();
    set_queue(0, 1'b1, 1'b0, 3, 255, 0);
    set_queue(1, 1'b1, 1'b0, 3, 1, 0);
    set_queue(2, 1'b1, 1'b0, 2, 1, 0);
    traffic(32'h7, 1, 1, 0);
    offer_gap[0] = 500;
    queue_producer[0] = queue_consumer[0] + 16'd4;
    run(2000);
    begin
      int errors_before;
      errors_before = errors;
      idle_bound = 2;
      clear_stats();
      n_idle_decisions = 0;
      n_wait_decisions = 0;
      run(6000);
      $display("level wait: bags q0:%0d q1:%0d q2:%0d, errors %0d", bags_granted[0],
               bags_granted[1], bags_granted[2], errors - errors_before);
      $display("level wait: refill decisions %0d, decisions with every level waiting %0d",
               n_idle_decisions, n_wait_decisions);

      // Queue 2 can take every other decision, because no queue is granted twice in a row, and
      // about 3,000 bags are expected. Served only while queue 1 holds credit, it would get half.
      if (bags_granted[2] < 2600) fail("level 2 was not served while level 3 waited");
      if (bags_granted[1] < 1000) fail("level 3 queue of weight 1 slowed down");
    end
    offer_gap[0] = 0;
    idle_bound = 70;
    hold_pct = 10;
    take_pct = 20;
    bump_pct = 5;
  endtask

  task automatic level_wait_full_case();
    // the same wait while every slot is in use, so the level below takes each freed slot
    directed_traffic();
    set_queue(0, 1'b1, 1'b0, 3, 255, 0);
    set_queue(1, 1'b1, 1'b0, 3, 1, 0);
    for (int q = 2; q < 6; q++) set_queue(q, 1'b1, 1'b0, 2, 1, 0);
    traffic(32'h3f, 1, 1, 0);
    offer_gap[0] = 500;
    free_base = 400;
    queue_producer[0] = queue_consumer[0] + 16'd4;
    run(3000);
    begin
      int errors_before;
      longint total;
      errors_before = errors;
      idle_bound = 2;
      clear_stats();
      run(20000);
      total = 0;
      for (int q = 0; q < 6; q++) total += bags_granted[q];
      $display("level wait, slots in use: bags q0:%0d q1:%0d level 2:%0d, errors %0d",
               bags_granted[0], bags_granted[1], total - bags_granted[0] - bags_granted[1],
               errors - errors_before);

      // A round of queue 1 is 32 one-row bags. Since a queue takes at most every second
      // decision, the level below gets as many in the round, and it also takes the slots freed
      // in the wait of at most 64 cycles, about 0.3 a cycle. So queue 1 keeps over 30% of the
      // slots. Were the wait restarted at each freed slot, it would get none after one round.
      if (bags_granted[1] * 10 < total * 3) fail("level 3 queue out of credit was starved");
    end
    offer_gap[0] = 0;
    free_base = 10;
    idle_bound = 70;
    hold_pct = 10;
    take_pct = 20;
    bump_pct = 5;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'(seed) * 32'h9e37_79b9 + 32'h1234_5679;
    queue_cfg = '0;
    queue_producer = '0;
    offer = '0;
    offer_valid = '0;
    queue_intake_hold = '0;
    n_withdrawn = 0;
    for (int q = 0; q < MaxQueues; q++) begin
      withdraw_pct[q] = 0;
      offer_gap[q] = 0;
      keep_slots[q] = 1'b0;
    end
    job_take_queue = '0;
    slot_free = '0;
    for (int q = 0; q < MaxQueues; q++) begin
      rows_min[q]  = 1;
      rows_max[q]  = 32;
      empty_pct[q] = 0;
      offer_pct[q] = 0;
    end
    all_off();
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    traffic_on = 1'b1;

    if (LevelWait) begin
      level_wait_case();
      level_wait_full_case();
    end else begin
      main_cases();
    end

    $display("grants %0d, refill decisions %0d", n_grants, n_idle_decisions);
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", BenchName, errors);
      $fatal(1);
    end
    $display("PASS %s", BenchName);
    $finish;
  end

endmodule

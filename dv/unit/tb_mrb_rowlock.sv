module tb_mrb_rowlock #(
    parameter bit Shares = 1'b0
);
  import mrb_pkg::*;

  localparam mrb_cfg_t Cfg = MrbDefaultCfg;
  localparam int NumSlots = Cfg.slots_per_pipe;
  localparam int NumTickets = Cfg.optim_rows;
  localparam int Host = -1;
  localparam int Nobody = -2;
  localparam int AtOnce = 12;
  localparam int AgeLimit = 400;
  localparam int CycleLimit = 600000;
  localparam int HostShare = 32;
  localparam int OptShare = Cfg.row_locks - HostShare;
  localparam int GhostWindow = 4000;
  localparam int RateLocks = 64;
  localparam int ReentryCycles = 3;
  // reads of a slot that mrb_fetch may still send after its park pulse, beside the one waiting on
  // the request port: those behind its eight output credits
  localparam int SentAfterPark = 8;
  // reads of a slot that reach the check after its first held read
  localparam int ReadsAfterPark = 11;

  logic clk;
  logic rst_n = 1'b0;

  logic lock_cmd_valid;
  lock_cmd_t lock_cmd;
  logic lock_cmd_ready;
  logic lock_cmd_full;
  logic lock_ack;
  logic release_ack;
  logic opt_lock_valid;
  opt_lock_cmd_t opt_lock;
  logic opt_lock_ready;
  logic opt_ack_valid;
  opt_lock_ack_t opt_ack;
  logic [NumPorts-1:0] req_valid;
  row_req_t [NumPorts-1:0] req;
  logic [NumPorts-1:0] req_ready;
  logic [NumPorts-1:0] checked_valid;
  row_req_t [NumPorts-1:0] checked;
  logic [NumPorts-1:0] checked_ready;
  logic [NumPorts-1:0] park_valid;
  slot_t [NumPorts-1:0] park_slot;
  logic [NumPorts-1:0] unpark_valid;
  slot_t [NumPorts-1:0] unpark_slot;
  logic [NumPorts-1:0] delivered_valid;
  logic [NumPorts-1:0] delivered_epoch;
  logic inval_valid;
  row_inval_t inval;
  logic inval_ready;
  logic inval_done;
  logic [NumPorts-1:0] hold_event;

  mrb_rowlock #(
      .Cfg(Cfg)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .lock_cmd_valid (lock_cmd_valid),
      .lock_cmd       (lock_cmd),
      .lock_cmd_ready (lock_cmd_ready),
      .lock_cmd_full  (lock_cmd_full),
      .lock_ack       (lock_ack),
      .release_ack    (release_ack),
      .opt_lock_valid (opt_lock_valid),
      .opt_lock       (opt_lock),
      .opt_lock_ready (opt_lock_ready),
      .opt_ack_valid  (opt_ack_valid),
      .opt_ack        (opt_ack),
      .req_valid      (req_valid),
      .req            (req),
      .req_ready      (req_ready),
      .checked_valid  (checked_valid),
      .checked        (checked),
      .checked_ready  (checked_ready),
      .park_valid     (park_valid),
      .park_slot      (park_slot),
      .unpark_valid   (unpark_valid),
      .unpark_slot    (unpark_slot),
      .delivered_valid(delivered_valid),
      .delivered_epoch(delivered_epoch),
      .inval_valid    (inval_valid),
      .inval          (inval),
      .inval_ready    (inval_ready),
      .inval_done     (inval_done),
      .hold_event     (hold_event)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // requests seen by the testbench, keyed by the id carried in addr
  typedef struct {
    row_req_t request;
    int       pipe;
    int       accept_cycle;
    int       passed_cycle;
    logic     passed;
    logic     delivered;
    logic     epoch;
    int       due;
  } tracked_t;

  typedef enum {
    LockerIdle,
    LockerOffer,
    LockerWaitLock,
    LockerHeld,
    LockerWaitRelease
  } locker_state_e;

  // one lock holder: the host or an optimizer ticket
  typedef struct {
    locker_state_e state;
    lock_op_e      op;
    longint        key;
    int            accept_cycle;
    logic          at_once;
    int            hold_until;
    logic          inval_seen;
    logic          done_seen;
    logic          deferrable;
  } locker_t;

  tracked_t tracked[longint];
  longint undelivered[NumPorts][$];
  int park_balance[NumPorts][NumSlots];
  int park_allowance[NumPorts][NumSlots];

  // per row: lockers in acceptance order, the one granted, and its grant cycles
  int key_queue[longint][$];
  int key_granted[longint];
  int key_grants[longint][$];
  int last_release[longint];
  int release_backlog[longint];
  int opt_release_cycles[$];

  locker_t host;
  longint host_keys[$];
  locker_t ticket[NumTickets];
  int opt_offer;
  int inval_owner;
  logic inval_outstanding;
  int inval_done_at;
  logic inval_done_given;

  int seed;
  int cycle;
  longint next_id;
  int p_req;
  int p_ready;
  int p_cmd;
  int p_direct;
  int opt_limit;
  int hold_cycles;
  int passed_count;
  int parked_count;
  int host_locks;
  int opt_locks;
  int contended_grants;
  int max_wait;
  logic requests_on;
  logic fill_locks;
  logic fill_one_row;
  longint fill_key;
  logic host_manual;
  int opt_budget;
  logic hot_row;
  logic draining;
  logic [NumPorts-1:0] req_taken;
  logic two_rows;
  int late_failures;
  int pred_gone_hits;
  int pass_at_insert_hits;
  int pass_at_promote_hits;
  int join_pair_hits;
  logic join_last;
  logic host_queued;
  lock_op_e host_queued_op;
  longint host_queued_key;
  int acks_with_command_waiting;
  logic turn_check;
  logic opt_lock_pushed_last;
  int turn_due;
  int turn_checks;
  int host_refused;

  localparam string BenchName = Shares ? "tb_mrb_rowlock_share" : "tb_mrb_rowlock";

  task automatic fail(string reason);
    $display("FAIL %s: %s (cycle %0d)", BenchName, reason, cycle);
    $fatal(1);
  endtask

  // a directed case that misses its outcome is reported and the run goes on to the next case
  task automatic fail_late(string reason);
    $display("FAIL %s: %s (cycle %0d)", BenchName, reason, cycle);
    late_failures++;
  endtask

  function automatic longint key_of(table_t table_id, row_t row);
    return (longint'(table_id) << 32) | longint'(row);
  endfunction

  function automatic int granted_to(longint key);
    return key_granted.exists(key) ? key_granted[key] : Nobody;
  endfunction

  function automatic longint random_key();
    if (hot_row) return key_of(table_t'(0), row_t'(0));
    if (two_rows) return key_of(table_t'(0), row_t'($urandom_range(1)));
    return key_of(table_t'($urandom_range(3)), row_t'($urandom_range(5)));
  endfunction

  // a slot parked by an earlier pulse sends only the reads that mrb_fetch had picked before it
  function automatic int unparked_slot(int pipe);
    int start;
    int slot;
    start = $urandom_range(NumSlots - 1);
    for (int i = 0; i < NumSlots; i++) begin
      slot = (start + i) % NumSlots;
      if (park_balance[pipe][slot] == 0 || park_allowance[pipe][slot] > 0) return slot;
    end
    return -1;
  endfunction

  function automatic row_req_t random_request();
    row_req_t request;
    longint   key;
    request = '0;
    request.slot = slot_t'($urandom_range(NumSlots - 1));
    request.seq = seq_t'($urandom());
    if ($urandom_range(4) != 0 || hot_row) begin
      key = random_key();
      request.table_id = table_t'(key >> 32);
      request.row = row_t'(key);
    end else begin
      request.table_id = table_t'($urandom_range(63));
      request.row = row_t'($urandom());
    end
    request.version = $urandom();
    request.addr = addr_t'(next_id);
    request.fmt = FmtBf16;
    request.dim = dim_t'(8 * (1 + $urandom_range(63)));
    request.beats = beat_count_t'(1 + $urandom_range(31));
    request.weight = $urandom();
    request.direct = $urandom_range(99) < p_direct;
    next_id++;
    return request;
  endfunction

  function automatic string who(int id);
    return id == Host ? "host" : $sformatf("ticket %0d", id);
  endfunction

  task automatic model_reset();
    tracked.delete();
    key_queue.delete();
    key_granted.delete();
    key_grants.delete();
    last_release.delete();
    release_backlog.delete();
    opt_release_cycles.delete();
    for (int p = 0; p < NumPorts; p++) begin
      undelivered[p].delete();
      for (int s = 0; s < NumSlots; s++) begin
        park_balance[p][s]   = 0;
        park_allowance[p][s] = 0;
      end
    end
    host.state = LockerIdle;
    host.hold_until = 0;
    host_queued = 1'b0;
    host_keys.delete();
    for (int t = 0; t < NumTickets; t++) begin
      ticket[t].state = LockerIdle;
      ticket[t].hold_until = 0;
    end
    opt_offer = -1;
    inval_outstanding = 1'b0;
    inval_done_given = 1'b0;
  endtask

  task automatic drive_idle();
    lock_cmd_valid = 1'b0;
    lock_cmd = '0;
    opt_lock_valid = 1'b0;
    opt_lock = '0;
    req_valid = '0;
    req = '0;
    checked_ready = '0;
    delivered_valid = '0;
    delivered_epoch = '0;
    inval_ready = 1'b0;
    inval_done = 1'b0;
  endtask

  function automatic int free_ticket();
    int start;
    int busy;
    busy = 0;
    for (int t = 0; t < NumTickets; t++) busy += ticket[t].state != LockerIdle;
    if (busy >= opt_limit) return -1;
    start = $urandom_range(NumTickets - 1);
    for (int i = 0; i < NumTickets; i++) begin
      if (ticket[(start+i)%NumTickets].state == LockerIdle) return (start + i) % NumTickets;
    end
    return -1;
  endfunction

  function automatic int held_ticket(logic any_time);
    int start;
    start = $urandom_range(NumTickets - 1);
    for (int i = 0; i < NumTickets; i++) begin
      int t;
      t = (start + i) % NumTickets;
      if (ticket[t].state == LockerHeld && (any_time || cycle >= ticket[t].hold_until)) return t;
    end
    return -1;
  endfunction

  // stimulus for one cycle
  task automatic drive_cycle();
    for (int p = 0; p < NumPorts; p++) begin
      if (req_taken[p]) req_valid[p] = 1'b0;
      req_taken[p] = 1'b0;
      if (!req_valid[p] && requests_on && $urandom_range(99) < p_req && unparked_slot(p) >= 0) begin
        req_valid[p] = 1'b1;
        req[p] = random_request();
        req[p].slot = slot_t'(unparked_slot(p));
        if (park_balance[p][req[p].slot] != 0) park_allowance[p][req[p].slot]--;
      end
      checked_ready[p] = $urandom_range(99) < p_ready;
    end

    // deliveries come back after a random delay, in any order
    delivered_valid = '0;
    delivered_epoch = '0;
    for (int p = 0; p < NumPorts; p++) begin
      int pick;
      pick = -1;
      foreach (undelivered[p][i]) begin
        if (pick < 0 && tracked[undelivered[p][i]].due <= cycle && $urandom_range(3) != 0) pick = i;
      end
      if (pick >= 0) begin
        delivered_valid[p] = 1'b1;
        delivered_epoch[p] = tracked[undelivered[p][pick]].epoch;
        tracked[undelivered[p][pick]].delivered = 1'b1;
        undelivered[p].delete(pick);
      end
    end

    // host: one command at a time
    if (host.state == LockerIdle && cycle >= host.hold_until && !fill_locks && !host_manual &&
        !(draining && host_keys.size() == 0) && $urandom_range(99) < p_cmd) begin
      if (host_keys.size() != 0 && ($urandom_range(1) == 1 || draining)) begin
        host.op  = LockOpRelease;
        host.key = host_keys[$urandom_range(host_keys.size() - 1)];
      end else begin
        host.op  = $urandom_range(7) == 0 ? LockOpRelease : LockOpLock;
        host.key = random_key();
      end
      host.state = LockerOffer;
    end
    lock_cmd_valid = host.state == LockerOffer;
    lock_cmd = '{op: host.op, table_id: table_t'(host.key >> 32), row: row_t'(host.key)};

    // a command written while the last one is in progress waits on the port
    if (host_queued && host.state inside {LockerWaitLock, LockerWaitRelease}) begin
      lock_cmd_valid = 1'b1;
      lock_cmd = '{
          op: host_queued_op,
          table_id: table_t'(host_queued_key >> 32),
          row: row_t'(host_queued_key)
      };
    end

    // optimizer: many tickets, one command offered at a time
    if (opt_offer < 0 && $urandom_range(99) < p_cmd) begin
      int t;
      t = held_ticket(draining);
      if (t >= 0 && ($urandom_range(1) == 1 || draining)) begin
        ticket[t].op = LockOpRelease;
      end else if (!draining) begin
        t = opt_budget == 0 ? -1 : free_ticket();
        if (t >= 0 && opt_budget > 0) opt_budget--;
        if (t >= 0) begin
          ticket[t].op  = LockOpLock;
          if (fill_one_row) ticket[t].key = fill_key;
          else if (fill_locks) ticket[t].key = key_of(6'd2, row_t'(1000 + t));
          else ticket[t].key = random_key();
        end
      end else begin
        t = -1;
      end
      if (t >= 0) begin
        ticket[t].state = LockerOffer;
        opt_offer = t;
      end
    end
    opt_lock_valid = opt_offer >= 0;
    if (opt_offer >= 0) begin
      opt_lock = '{
          op: ticket[opt_offer].op,
          table_id: table_t'(ticket[opt_offer].key >> 32),
          row: row_t'(ticket[opt_offer].key),
          ticket: opt_ticket_t'(opt_offer)
      };
    end

    // cache side of the invalidation
    inval_ready = $urandom_range(2) != 0;
    inval_done = 1'b0;
    if (inval_outstanding && !inval_done_given && cycle >= inval_done_at) inval_done = 1'b1;
    if (!inval_outstanding && inval_valid && inval_ready && $urandom_range(4) == 0) begin
      inval_done = 1'b1;
    end
  endtask

  task automatic check_delivered_before(int accept_cycle, longint key);
    foreach (tracked[id]) begin
      if (tracked[id].passed && !tracked[id].delivered && !tracked[id].request.direct) begin
        if (key_of(tracked[id].request.table_id, tracked[id].request.row) == key) begin
          fail("lock acknowledged while a request of its row is undelivered");
        end
      end
      if (tracked[id].passed && !tracked[id].delivered &&
          tracked[id].passed_cycle < accept_cycle) begin
        fail("lock acknowledged before the older requests were delivered");
      end
    end
  endtask

  // a held request never waits through two grants of its row
  task automatic check_wait_bound(longint key);
    foreach (tracked[id]) begin
      if (!tracked[id].passed &&
          key_of(tracked[id].request.table_id, tracked[id].request.row) == key) begin
        int later;
        later = 0;
        foreach (key_grants[key][g]) later += key_grants[key][g] > tracked[id].accept_cycle;
        if (later >= 2) fail("held request overtaken by a later lock of its row");
      end
    end
  endtask

  function automatic locker_t get_locker(int id);
    return id == Host ? host : ticket[id];
  endfunction

  task automatic put_locker(int id, locker_t value);
    if (id == Host) host = value;
    else ticket[id] = value;
  endtask

  task automatic granted(int id);
    locker_t locker;
    longint key;
    locker = get_locker(id);
    key = locker.key;
    if (locker.state != LockerWaitLock) fail($sformatf("unexpected lock ack for %s", who(id)));
    if (locker.at_once) begin
      if (cycle - locker.accept_cycle > AtOnce) fail("lock of a locked row not acknowledged at once");
    end else begin
      int place;
      place = -1;
      if (key_queue.exists(key)) begin
        foreach (key_queue[key][i]) if (place < 0 && key_queue[key][i] == id) place = i;
      end
      if (place < 0) fail($sformatf("%s granted without a lock request", who(id)));
      // a host lock may pass optimizer locks that can still be waiting for a share entry
      for (int i = 0; i < place; i++) begin
        int ahead;
        ahead = key_queue[key][i];
        if (id != Host || ahead == Host || !ticket[ahead].deferrable) begin
          fail($sformatf("%s granted out of request order", who(id)));
        end
      end
      key_queue[key].delete(place);
      key_queue[key].push_front(id);
      if (granted_to(key) != Nobody) begin
        fail($sformatf("%s granted while %s holds the row", who(id), who(granted_to(key))));
      end
      check_delivered_before(locker.accept_cycle, key);
      key_granted[key] = id;
      key_grants[key].push_back(cycle);
      check_wait_bound(key);
      if (cycle - locker.accept_cycle > 50) contended_grants++;
      if (id == Host) host_keys.push_back(key);
    end
    locker.state = LockerHeld;
    locker.hold_until = cycle + $urandom_range(hold_cycles);
    put_locker(id, locker);
    if (id == Host) begin
      host.state = LockerIdle;
      host_locks++;
    end else begin
      opt_locks++;
    end
  endtask

  task automatic released(int id);
    locker_t locker;
    longint key;
    locker = get_locker(id);
    key = locker.key;
    if (locker.state != LockerWaitRelease) fail($sformatf("unexpected release ack for %s", who(id)));
    if (locker.at_once) begin
      if (cycle - locker.accept_cycle > AtOnce) fail("release of a free row not at once");
    end else begin
      if (!locker.inval_seen || !locker.done_seen) begin
        fail("release acknowledged before the invalidation completed");
      end
      if (granted_to(key) != id) fail("release of a row not held");
      void'(key_queue[key].pop_front());
      key_granted[key] = Nobody;
      last_release[key] = cycle;
      release_backlog[key] = 0;
      foreach (tracked[other]) release_backlog[key] += !tracked[other].passed;
      if (id != Host) opt_release_cycles.push_back(cycle);
      if (id == Host) begin
        foreach (host_keys[i]) begin
          if (host_keys[i] == key) begin
            host_keys.delete(i);
            break;
          end
        end
      end
    end
    locker.state = LockerIdle;
    put_locker(id, locker);
  endtask

  task automatic accepted(int id);
    locker_t locker;
    longint key;
    locker = get_locker(id);
    key = locker.key;
    locker.accept_cycle = cycle;
    locker.inval_seen = 1'b0;
    locker.done_seen = 1'b0;
    if (locker.op == LockOpLock) begin
      locker.state   = LockerWaitLock;
      locker.at_once = id == Host && granted_to(key) == Host;
      locker.deferrable = 1'b0;
      if (id != Host) begin
        int occupied;
        while (opt_release_cycles.size() != 0 && cycle - opt_release_cycles[0] > GhostWindow) begin
          void'(opt_release_cycles.pop_front());
        end
        occupied = opt_release_cycles.size();
        for (int t = 0; t < NumTickets; t++) begin
          occupied += t != id && ticket[t].state inside {LockerWaitLock, LockerHeld, LockerWaitRelease};
        end
        locker.deferrable = occupied >= OptShare;
      end
      if (!locker.at_once) key_queue[key].push_back(id);
    end else begin
      locker.state   = LockerWaitRelease;
      locker.at_once = id == Host && granted_to(key) != Host;
    end
    put_locker(id, locker);
  endtask

  // cover counts of the engine races, read from inside the design only to show that a case hit them
  task automatic sample_races();
    logic join_now;
    if (!rst_n) return;
    if (dut.decide_valid_q && !dut.decide_host_q && dut.tail_hit_q && !dut.tail_bypass &&
        !(dut.entry_valid_q[dut.tail_idx_q] && !dut.free_mask[dut.tail_idx_q])) begin
      pred_gone_hits++;
    end
    join_now = dut.join_mask != '0;
    if (join_now && join_last) join_pair_hits++;
    join_last = join_now;
    for (int i = 0; i < Cfg.row_locks; i++) begin
      if (dut.join_mask[i]) begin
        longint key;
        key = dut.insert_mask[i] ?
            key_of(dut.insert_key.table_id, dut.insert_key.row) :
            key_of(dut.entry_key_q[i].table_id, dut.entry_key_q[i].row);
        for (int p = 0; p < NumPorts; p++) begin
          if (dut.u_check.b_pass[p] && !dut.u_check.b_req_q[p].direct &&
              key_of(dut.u_check.b_req_q[p].table_id, dut.u_check.b_req_q[p].row) == key) begin
            if (dut.insert_mask[i]) pass_at_insert_hits++;
            else pass_at_promote_hits++;
          end
        end
      end
    end
  endtask

  // outputs and transfers of this cycle, after the inputs settle
  task automatic observe();
    for (int p = 0; p < NumPorts; p++) begin
      if (park_valid[p] && !hold_event[p]) fail("slot parked without a held read");
      if (park_valid[p] && park_balance[p][park_slot[p]] != 0) fail("parked slot parked again");
    end
    sample_races();

    // A host lock waiting through an acknowledge, with an optimizer lock waiting for its place
    // since the cycle before, is taken in the next cycle: the optimizer lock takes the
    // acknowledge cycle and the host the one after.
    if (turn_check && turn_due == cycle) begin
      if (!(lock_cmd_valid && lock_cmd_ready)) begin
        fail("host lock not taken in the cycle after the acknowledge");
      end
      turn_checks++;
      turn_due = 0;
    end
    if (turn_check && (lock_ack || release_ack) && host_queued && host_queued_op == LockOpLock &&
        opt_lock_pushed_last) begin
      turn_due = cycle + 1;
    end
    opt_lock_pushed_last = opt_lock_valid && opt_lock_ready && opt_lock.op == LockOpLock;

    // acknowledges first: a release acknowledged now frees its row for this cycle
    if ((lock_ack || release_ack) && lock_cmd_valid) acks_with_command_waiting++;
    if (lock_ack) granted(Host);
    if (release_ack) released(Host);
    if (host_queued && host.state == LockerIdle) begin
      host.op = host_queued_op;
      host.key = host_queued_key;
      host.state = LockerOffer;
      host_queued = 1'b0;
    end
    if (opt_ack_valid) begin
      if (opt_ack.op == LockOpLock) granted(int'(opt_ack.ticket));
      else if (opt_ack.op == LockOpRelease) released(int'(opt_ack.ticket));
      else fail("bad optimizer acknowledge");
    end

    // command handshakes
    if (lock_cmd_valid && lock_cmd_ready) begin
      if (lock_ack || release_ack) fail("lock command taken in the cycle of an acknowledge");
      if (host.state != LockerOffer) fail("lock command taken while the last one is in progress");
      if (host.op == LockOpLock && granted_to(host.key) != Host && host_keys.size() >= HostShare) begin
        if (!lock_cmd_full) fail("host lock of a new row taken beyond the host share");
        host.state = LockerIdle;
        host_refused++;
      end else begin
        if (lock_cmd_full) fail("host lock refused within the host share");
        accepted(Host);
      end
    end else if (lock_cmd_full) begin
      fail("lock_cmd_full without lock_cmd_ready");
    end
    if (opt_lock_valid && opt_lock_ready) begin
      accepted(opt_offer);
      opt_offer = -1;
    end

    // invalidation
    if (inval_done && !inval_outstanding && !(inval_valid && inval_ready)) begin
      fail("testbench gave inval_done without a request");
    end
    if (inval_valid && inval_ready) begin
      int owner;
      locker_t locker;
      owner = granted_to(key_of(inval.table_id, inval.row));
      if (owner == Nobody) fail("invalidation of a row nobody holds");
      locker = get_locker(owner);
      if (locker.state != LockerWaitRelease) fail("invalidation of a row not being released");
      locker.inval_seen = 1'b1;
      locker.done_seen = inval_done;
      put_locker(owner, locker);
      inval_owner = owner;
      inval_outstanding = !inval_done;
      inval_done_given = inval_done;
      inval_done_at = cycle + $urandom_range(20);
    end else if (inval_done) begin
      locker_t locker;
      locker = get_locker(inval_owner);
      locker.done_seen = 1'b1;
      put_locker(inval_owner, locker);
      inval_outstanding = 1'b0;
      inval_done_given = 1'b1;
    end

    // request path
    for (int p = 0; p < NumPorts; p++) begin
      if (req_valid[p] && req_ready[p]) begin
        tracked_t entry;
        entry.request = req[p];
        entry.pipe = p;
        entry.passed = 1'b0;
        entry.delivered = 1'b0;
        entry.passed_cycle = 0;
        entry.accept_cycle = cycle;
        entry.epoch = 1'b0;
        entry.due = 0;
        tracked[longint'(req[p].addr)] = entry;
        req_taken[p] = 1'b1;
      end
      if (checked_valid[p] && checked_ready[p]) begin
        longint id;
        row_req_t expected;
        id = longint'(checked[p].addr);
        if (!tracked.exists(id)) fail("checked request never issued");
        if (tracked[id].passed) fail("request passed twice");
        if (tracked[id].pipe != p) fail("request changed pipe");
        expected = tracked[id].request;
        expected.epoch = checked[p].epoch;
        if (checked[p] != expected) fail("request payload changed");
        if (!checked[p].direct && granted_to(key_of(checked[p].table_id, checked[p].row)) != Nobody)
          fail("request of a locked row passed");
        tracked[id].passed = 1'b1;
        tracked[id].passed_cycle = cycle;
        tracked[id].epoch = checked[p].epoch;
        tracked[id].due = cycle + 1 + $urandom_range(40);
        if (cycle - tracked[id].accept_cycle > max_wait) max_wait = cycle - tracked[id].accept_cycle;
        undelivered[p].push_back(id);
        passed_count++;
      end
      if (hold_event[p]) parked_count++;
      if (park_valid[p]) begin
        park_balance[p][park_slot[p]]++;
        park_allowance[p][park_slot[p]] = SentAfterPark;
      end
      if (unpark_valid[p]) begin
        park_balance[p][unpark_slot[p]]--;
        if (park_balance[p][unpark_slot[p]] < 0) fail("unpark without a park");
      end
    end
  endtask

  task automatic run_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      cycle++;
      if (cycle > CycleLimit) fail("watchdog");
      if (cycle % 256 == 0) begin
        foreach (tracked[id]) begin
          longint key;
          int since;
          key   = key_of(tracked[id].request.table_id, tracked[id].request.row);
          since = tracked[id].accept_cycle;
          if (last_release.exists(key) && last_release[key] > since) since = last_release[key];
          // held reads re-enter one every three cycles per pipe, so a long backlog adds to the limit
          if (!tracked[id].passed && granted_to(key) == Nobody &&
              cycle - since > AgeLimit * 100 / p_ready +
              (release_backlog.exists(key) ? ReentryCycles * release_backlog[key] : 0)) begin
            fail($sformatf("request on pipe %0d still held %0d cycles after its row was unlocked",
                           tracked[id].pipe, cycle - since));
          end
        end
      end
      drive_cycle();
      #1;
      observe();
    end
  endtask

  task automatic do_reset(int length);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    model_reset();
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic logic lockers_busy();
    if (host.state != LockerIdle || host_keys.size() != 0) return 1'b1;
    for (int t = 0; t < NumTickets; t++) if (ticket[t].state != LockerIdle) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int held_count();
    int count;
    count = 0;
    for (int t = 0; t < NumTickets; t++) count += ticket[t].state == LockerHeld;
    return count;
  endfunction

  function automatic int count_tickets(locker_state_e state);
    int count;
    count = 0;
    for (int t = 0; t < NumTickets; t++) count += ticket[t].state == state;
    return count;
  endfunction

  // wait until the host command in flight is acknowledged
  task automatic wait_host(int limit, string what);
    int guard;
    guard = 0;
    while (host.state != LockerIdle && host.state != LockerHeld) begin
      guard++;
      if (guard > limit) fail($sformatf("%s not acknowledged within %0d cycles", what, limit));
      run_cycles(1);
    end
  endtask

  task automatic host_command(lock_op_e op, longint key, int limit, string what);
    host.op = op;
    host.key = key;
    host.state = LockerOffer;
    wait_host(limit, what);
  endtask

  // no request of the row accepted before the cycle may still be waiting
  task automatic check_none_waiting(longint key, int cutoff, string what);
    foreach (tracked[id]) begin
      if (!tracked[id].passed && tracked[id].accept_cycle < cutoff && !tracked[id].request.direct &&
          key_of(tracked[id].request.table_id, tracked[id].request.row) == key) begin
        fail(what);
      end
    end
  endtask

  // stop new work, release every lock and wait for every request to drain
  task automatic drain_all();
    int guard;
    requests_on = 1'b0;
    fill_locks = 1'b0;
    draining = 1'b1;
    guard = 0;
    while (1) begin
      logic busy;
      busy = lockers_busy();
      for (int p = 0; p < NumPorts; p++) begin
        busy |= (req_valid[p] && !req_taken[p]) || undelivered[p].size() != 0;
      end
      foreach (tracked[id]) busy |= !tracked[id].passed;
      if (!busy) break;
      guard++;
      if (guard > 40000) fail("requests or locks did not drain");
      p_cmd = 50;
      hold_cycles = 0;
      run_cycles(1);
    end
    run_cycles(5);
    for (int p = 0; p < NumPorts; p++) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (park_balance[p][s] != 0) fail("park and unpark pulses do not pair up");
      end
    end
    tracked.delete();
    requests_on = 1'b1;
    draining = 1'b0;
  endtask

  task automatic main_cases();
    // light traffic, then heavy, with long and short holds
    p_req   = 40;
    p_ready = 70;
    p_cmd   = 20;
    run_cycles(5000);
    p_req = 95;
    p_ready = 50;
    hold_cycles = 300;
    run_cycles(10000);
    drain_all();

    // one hot row locked again and again by both clients while requests of it wait
    $display("longest request wait %0d cycles under random locks", max_wait);
    max_wait = 0;
    hot_row = 1'b1;
    opt_limit = NumTickets;
    p_req = 90;
    p_ready = 80;
    p_cmd = 60;
    hold_cycles = 10;
    run_cycles(8000);
    drain_all();
    hot_row = 1'b0;
    opt_limit = 16;
    $display("longest request wait %0d cycles on one hot row", max_wait);
    max_wait = 0;

    // host holds R, optimizer locks of R fill its share and more wait; a host
    // lock of Q is still acknowledged, then all optimizer locks go in order
    begin
      longint row_r;
      longint row_q;
      int locks_before;
      row_r = key_of(6'd1, row_t'(7));
      row_q = key_of(6'd1, row_t'(8));
      host_manual = 1'b1;
      p_req = 60;
      p_ready = 80;
      p_cmd = 0;
      hold_cycles = 1000000;
      host_command(LockOpLock, row_r, 400, "host lock of R");
      opt_limit = NumTickets - 1;
      opt_budget = NumTickets - 1;
      fill_one_row = 1'b1;
      fill_key = row_r;
      p_cmd = 100;
      while (count_tickets(LockerWaitLock) < NumTickets - 1) run_cycles(1);
      run_cycles(200);
      locks_before = opt_locks;
      host_command(LockOpLock, row_q, 400, "host lock of Q with the optimizer share full");
      host_command(LockOpRelease, row_r, 400, "host release of R");
      hold_cycles = 20;
      while (opt_locks - locks_before < NumTickets - 1) run_cycles(1);
      fill_one_row = 1'b0;
      opt_budget = -1;
      host_command(LockOpRelease, row_q, 400, "host release of Q");
      host_manual = 1'b0;
      drain_all();
      opt_limit = 16;
    end

    // host share full: a lock of a new row is refused and a relock acknowledged, while
    // optimizer locks go on
    begin
      int locks_before;
      int refused_before;
      host_manual = 1'b1;
      p_cmd = 0;
      hold_cycles = 1000000;
      for (int i = 0; i < HostShare; i++) begin
        host_command(LockOpLock, key_of(6'd3, row_t'(2000 + i)), 400, "host lock within its share");
      end
      locks_before = opt_locks;
      p_cmd = 50;
      hold_cycles = 20;
      for (int i = 0; i < 20; i++) begin
        refused_before = host_refused;
        host_command(LockOpLock, key_of(6'd3, row_t'(2000 + HostShare + i)), AtOnce,
                     "host lock beyond the host share");
        if (host_refused != refused_before + 1) fail("host lock beyond the host share not refused");
        host_command(LockOpLock, key_of(6'd3, row_t'(2000 + i)), AtOnce, "host relock at the share");
        run_cycles($urandom_range(50));
      end
      run_cycles(1000);
      if (opt_locks - locks_before < 20) fail("optimizer locks stopped while the host share was full");
      host_manual = 1'b0;
      do_reset(3);
    end

    // a released host lock stops counting at its release acknowledge, while reads that it
    // held still wait behind a stalled output
    begin
      longint row_r;
      int parked_before;
      int refused_before;
      int waiting;
      int release_cycle;
      row_r = key_of(6'd0, row_t'(0));
      host_manual = 1'b1;
      p_direct = 0;
      p_cmd = 0;
      p_req = 0;
      p_ready = 100;
      hold_cycles = 1000000;
      host_command(LockOpLock, row_r, 400, "host lock of R");
      for (int i = 1; i < HostShare; i++) begin
        host_command(LockOpLock, key_of(6'd3, row_t'(3000 + i)), 400, "host lock within its share");
      end
      hot_row = 1'b1;
      parked_before = parked_count;
      p_req = 100;
      p_ready = 1;
      run_cycles(100);
      if (parked_count - parked_before < 20) fail("too few requests held by the host lock");
      p_req = 0;
      refused_before = host_refused;
      host_command(LockOpRelease, row_r, 400, "host release of R at the host share");
      release_cycle = cycle;
      host.op = LockOpLock;
      host.key = key_of(6'd3, row_t'(3100));
      host.state = LockerOffer;
      while (host.state == LockerOffer) begin
        if (cycle - release_cycle > AtOnce) fail("host lock after a release acknowledge not taken");
        run_cycles(1);
      end
      if (host_refused != refused_before) fail("host lock refused after a release acknowledge");
      waiting = 0;
      foreach (tracked[id]) waiting += !tracked[id].passed;
      if (waiting == 0) fail("no held read left when the next host lock was taken");
      hot_row = 1'b0;
      p_ready = 80;
      wait_host(2000, "host lock after a release acknowledge at the share");
      host_command(LockOpRelease, key_of(6'd3, row_t'(3100)), 400, "host release");
      for (int i = 1; i < HostShare; i++) begin
        host_command(LockOpRelease, key_of(6'd3, row_t'(3000 + i)), 400, "host release");
      end
      host_manual = 1'b0;
      p_direct = 3;
      p_req = 60;
      drain_all();
    end

    // a host relock of R waits for the ghost of R, whose held requests cannot
    // re-enter while the output is stalled
    begin
      longint row_r;
      int parked_before;
      int release_cycle;
      row_r = key_of(6'd0, row_t'(0));
      host_manual = 1'b1;
      hot_row = 1'b1;
      p_direct = 0;
      p_cmd = 0;
      p_req = 0;
      p_ready = 100;
      hold_cycles = 1000000;
      host_command(LockOpLock, row_r, 400, "host lock of R");
      parked_before = parked_count;
      p_req = 100;
      p_ready = 1;
      run_cycles(100);
      if (parked_count - parked_before < 20) fail("too few requests held by the host lock");
      host_command(LockOpRelease, row_r, 400, "host release of R");
      release_cycle = cycle;
      host.op = LockOpLock;
      host.key = row_r;
      host.state = LockerOffer;
      run_cycles(300);
      if (host.state != LockerWaitLock) fail("host relock acknowledged while a ghost of R remains");
      p_ready = 80;
      p_req = 0;
      wait_host(3000, "host relock of R");
      check_none_waiting(row_r, release_cycle, "held request still waiting at the relock");
      host_command(LockOpRelease, row_r, 400, "host release of the relock");
      host_manual = 1'b0;
      p_req = 80;
      drain_all();
    end

    // requests held by a host lock of R all pass before the optimizer lock
    // chained behind it is granted
    begin
      longint row_r;
      int parked_before;
      int release_cycle;
      row_r = key_of(6'd0, row_t'(0));
      host_manual = 1'b1;
      p_cmd = 0;
      p_req = 0;
      p_ready = 100;
      hold_cycles = 1000000;
      host_command(LockOpLock, row_r, 400, "host lock of R");
      parked_before = parked_count;
      p_req = 100;
      p_ready = 30;
      run_cycles(60);
      opt_limit = 1;
      fill_one_row = 1'b1;
      fill_key = row_r;
      p_cmd = 100;
      while (count_tickets(LockerWaitLock) == 0) run_cycles(1);
      p_cmd = 0;
      run_cycles(60);
      if (parked_count - parked_before < 20) fail("too few requests held by the host lock");
      host_command(LockOpRelease, row_r, 400, "host release of R");
      release_cycle = cycle;
      while (count_tickets(LockerHeld) == 0) begin
        if (cycle - release_cycle > 5000) fail("optimizer lock behind the host not granted");
        run_cycles(1);
      end
      check_none_waiting(row_r, release_cycle, "held request parked again by the next lock");
      fill_one_row = 1'b0;
      host_manual = 1'b0;
      hot_row = 1'b0;
      p_direct = 3;
      p_req = 60;
      drain_all();
      opt_limit = 16;
    end

    // the next host command waits on the port through each acknowledge, as a LOCK_CMD
    // written while BUSY is set does
    begin
      longint row_r;
      row_r = key_of(6'd4, row_t'(33));
      host_manual = 1'b1;
      p_cmd = 0;
      p_req = 60;
      p_ready = 70;
      hold_cycles = 1000000;
      acks_with_command_waiting = 0;
      for (int round = 0; round < 20; round++) begin
        host.op = LockOpLock;
        host.key = row_r;
        host.state = LockerOffer;
        while (host.state == LockerOffer) run_cycles(1);
        host_queued = 1'b1;
        host_queued_op = round % 4 == 3 ? LockOpLock : LockOpRelease;
        host_queued_key = row_r;
        wait_host(3000, "host command queued behind a lock");
        if (host.state == LockerHeld || host_keys.size() != 0) begin
          host.op = LockOpRelease;
          host.key = row_r;
          host.state = LockerOffer;
          while (host.state == LockerOffer) run_cycles(1);
          host_queued = 1'b1;
          host_queued_op = LockOpLock;
          host_queued_key = row_r;
          wait_host(3000, "host lock queued behind a release");
          host_command(LockOpRelease, row_r, 3000, "host release of R");
        end
        run_cycles($urandom_range(20));
      end
      $display("host acknowledges with the next command waiting: %0d", acks_with_command_waiting);
      if (acks_with_command_waiting < 20) fail("too few acknowledges with a command waiting");
      host_manual = 1'b0;
      drain_all();
    end

    // host locks of new rows queued behind each other while the optimizer offers locks at random
    begin
      host_manual = 1'b1;
      requests_on = 1'b0;
      p_cmd = 60;
      hold_cycles = 4;
      opt_limit = 16;
      turn_check = 1'b1;
      turn_checks = 0;
      for (int round = 0; round < 500; round++) begin
        longint row_a;
        longint row_b;
        row_a = key_of(6'd9, row_t'(2 * round));
        row_b = key_of(6'd9, row_t'(2 * round + 1));
        host.op = LockOpLock;
        host.key = row_a;
        host.state = LockerOffer;
        while (host.state == LockerOffer) run_cycles(1);
        host_queued = 1'b1;
        host_queued_op = LockOpLock;
        host_queued_key = row_b;
        wait_host(3000, "host lock queued behind a lock");
        host_command(LockOpRelease, row_a, 3000, "host release of the first row");
        host_command(LockOpRelease, row_b, 3000, "host release of the second row");
      end
      turn_check = 1'b0;
      $display("host locks checked in the cycle after an acknowledge: %0d", turn_checks);
      if (turn_checks < 20) fail("too few host locks waiting through an acknowledge");
      host_manual = 1'b0;
      requests_on = 1'b1;
      drain_all();
    end

    // random traffic with a reset in the middle and a request right after it
    p_req = 80;
    p_ready = 60;
    p_cmd = 30;
    hold_cycles = 150;
    run_cycles(8000);
    do_reset(3);
    cycle++;
    drive_cycle();
    #1;
    observe();
    run_cycles(8000);

    // backpressure only
    p_ready = 15;
    run_cycles(4000);
    drain_all();

    // lock rate: optimizer locks of distinct rows, offered every cycle, no requests
    begin
      int locks_before;
      int start_cycle;
      requests_on = 1'b0;
      p_ready = 100;
      p_cmd = 100;
      hold_cycles = 1000000;
      fill_locks = 1'b1;
      opt_limit = RateLocks;
      opt_budget = RateLocks;
      locks_before = opt_locks;
      start_cycle = cycle;
      while (opt_locks - locks_before < RateLocks && cycle - start_cycle < 100 * RateLocks) run_cycles(1);
      $display("lock rate: %0d optimizer locks acknowledged in %0d cycles", RateLocks, cycle - start_cycle);
      if (cycle - start_cycle > 2 * RateLocks + 32) fail("optimizer locks slower than one every two cycles");
      fill_locks = 1'b0;
      opt_budget = -1;
      drain_all();
      opt_limit = 16;
    end

    // optimizer lock of R compared while the ghost of a released host lock of R is freed
    begin
      longint row_r;
      row_r = key_of(6'd0, row_t'(0));
      host_manual = 1'b1;
      hot_row = 1'b1;
      p_direct = 0;
      p_cmd = 0;
      p_ready = 100;
      hold_cycles = 1000000;
      for (int delay = 0; delay < 40; delay++) begin
        int guard;
        p_req = delay % 2 == 0 ? 0 : 40;
        host_command(LockOpLock, row_r, 400, "host lock of R");
        run_cycles(20);
        host.op = LockOpRelease;
        host.key = row_r;
        host.state = LockerOffer;
        while (host.state == LockerOffer) run_cycles(1);
        run_cycles(delay);
        ticket[0].op = LockOpLock;
        ticket[0].key = row_r;
        ticket[0].state = LockerOffer;
        opt_offer = 0;
        wait_host(400, "host release of R");
        guard = 0;
        while (ticket[0].state != LockerHeld) begin
          guard++;
          if (guard > 2000) fail("optimizer lock after a freed ghost of R never acknowledged");
          run_cycles(1);
        end
        ticket[0].op = LockOpRelease;
        ticket[0].state = LockerOffer;
        opt_offer = 0;
        while (ticket[0].state != LockerIdle) run_cycles(1);
      end
      if (pred_gone_hits == 0) fail("no lock was compared against a predecessor freed before insertion");
      $display("locks inserted after their compared predecessor was freed: %0d", pred_gone_hits);
      host_manual = 1'b0;
      p_req = 60;
      drain_all();
    end

    // reads of one row compared in the cycle that a lock of it starts blocking, both for a
    // lock at the head of its chain and for one promoted by a free
    begin
      opt_limit = 4;
      fill_one_row = 1'b1;
      fill_key = key_of(6'd0, row_t'(0));
      p_req = 100;
      p_ready = 100;
      p_cmd = 100;
      hold_cycles = 5;
      run_cycles(6000);
      fill_one_row = 1'b0;
      hot_row = 1'b0;
      p_direct = 3;
      drain_all();
      opt_limit = 16;
      $display("reads passed as a lock started blocking: %0d at insert, %0d at promotion",
               pass_at_insert_hits, pass_at_promote_hits);
      if (pass_at_insert_hits == 0 || pass_at_promote_hits == 0) begin
        fail("no read passed in the cycle a lock started blocking");
      end
    end

    // locks of two rows start blocking in consecutive cycles under continuous reads of both
    begin
      two_rows = 1'b1;
      p_direct = 0;
      p_req = 100;
      p_ready = 100;
      p_cmd = 0;
      hold_cycles = 1000000;
      run_cycles(200);
      for (int round = 0; round < 30; round++) begin
        int start;
        start = cycle;
        for (int t = 0; t < 2; t++) begin
          ticket[t].op = LockOpLock;
          ticket[t].key = key_of(6'd0, row_t'(t));
          ticket[t].state = LockerOffer;
          opt_offer = t;
          run_cycles(1);
          if (opt_offer >= 0) fail("optimizer lock not taken at once");
        end
        while (ticket[0].state != LockerHeld || ticket[1].state != LockerHeld) begin
          if (cycle - start > AgeLimit) fail("lock started blocking during a drain not acknowledged");
          run_cycles(1);
        end
        run_cycles($urandom_range(30));
        for (int t = 0; t < 2; t++) begin
          ticket[t].op = LockOpRelease;
          ticket[t].state = LockerOffer;
          opt_offer = t;
          while (ticket[t].state != LockerIdle) run_cycles(1);
        end
        run_cycles($urandom_range(60));
      end
      $display("locks that started blocking in consecutive cycles: %0d", join_pair_hits);
      if (join_pair_hits == 0) fail("no two locks started blocking in consecutive cycles");
      two_rows = 1'b0;
      p_direct = 3;
      p_req = 60;
      drain_all();
    end

    $display("requests passed %0d, parked %0d, host locks %0d, optimizer locks %0d",
             passed_count, parked_count, host_locks, opt_locks);
    $display("grants after a wait behind another lock %0d, longest request wait %0d cycles",
             contended_grants, max_wait);
    if (parked_count < 100 || host_locks < 50 || opt_locks < 200 || contended_grants < 20) begin
      fail("too few holds or locks to be a test");
    end
  endtask

  task automatic share_cases();
    drain_all();

    // 64 bags of pipe 0 each hold 1 + d reads of a locked row (issued in runs), and then a read
    // of another row must still pass on each pipe
    begin
      localparam int Run = 1 + ReadsAfterPark;
      longint row_x;
      int guard;
      int stalled_at;
      row_req_t request;
      row_x = key_of(6'd7, row_t'(5));
      host_manual = 1'b1;
      requests_on = 1'b0;
      p_cmd = 0;
      p_ready = 100;
      hold_cycles = 1000000;
      host_command(LockOpLock, row_x, 400, "host lock of X");
      stalled_at = -1;
      for (int n = 0; n < NumSlots * Run && stalled_at < 0; n++) begin
        request = random_request();
        request.slot = slot_t'(n / Run);
        request.table_id = table_t'(row_x >> 32);
        request.row = row_t'(row_x);
        request.direct = 1'b0;
        // let the clock edge take the last request before the next one is driven
        @(posedge clk);
        #1;
        req_taken[0] = 1'b0;
        req[0] = request;
        req_valid[0] = 1'b1;
        guard = 0;
        while (!req_taken[0] && guard < 50) begin
          guard++;
          run_cycles(1);
        end
        if (!req_taken[0]) stalled_at = n;
      end
      if (stalled_at >= 0) begin
        fail_late($sformatf("pipe 0 took no more reads after %0d held reads of %0d slots",
                            stalled_at, NumSlots));
      end
      for (int p = 0; p < NumPorts; p++) begin
        request = random_request();
        request.slot = slot_t'(0);
        request.table_id = table_t'(row_x >> 32);
        request.row = row_t'(row_x) + 1;
        request.direct = 1'b0;
        @(posedge clk);
        #1;
        req_taken[p] = 1'b0;
        req[p] = request;
        req_valid[p] = 1'b1;
        guard = 0;
        while (!tracked.exists(longint'(request.addr)) || !tracked[longint'(request.addr)].passed) begin
          guard++;
          if (guard > 200) break;
          run_cycles(1);
        end
        if (guard > 200) begin
          fail_late($sformatf("read of another row on pipe %0d stalled behind %0d held reads of one row",
                              p, stalled_at < 0 ? NumSlots * Run : stalled_at));
        end
      end
      host_command(LockOpRelease, row_x, 400, "host release of X");
      host_manual = 1'b0;
      requests_on = 1'b1;
      p_req = 60;
      drain_all();
    end

    // host relocks at the host share
    begin
      longint row_r;
      int guard;
      row_r = key_of(6'd5, row_t'(91));
      host_manual = 1'b1;
      requests_on = 1'b0;
      p_cmd = 0;
      hold_cycles = 1000000;
      host_command(LockOpLock, row_r, 400, "host lock of row 91");
      for (int i = 0; i < 40; i++) host_command(LockOpLock, row_r, 400, "host relock of row 91");
      for (int i = 0; i < HostShare - 1; i++) begin
        host_command(LockOpLock, key_of(6'd5, row_t'(100 + i)), 400, "host lock after 40 relocks");
      end
      host.op = LockOpLock;
      host.key = row_r;
      host.state = LockerOffer;
      guard = 0;
      while (host.state != LockerIdle && host.state != LockerHeld && guard < 400) begin
        guard++;
        run_cycles(1);
      end
      if (host.state == LockerOffer) fail_late("host relock at the host share not accepted");
      else if (host.state == LockerWaitLock) fail_late("host relock at the host share not acknowledged");
      host.state = LockerIdle;
      host_manual = 1'b0;
      requests_on = 1'b1;
      do_reset(3);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    next_id = 1;
    passed_count = 0;
    parked_count = 0;
    host_locks = 0;
    opt_locks = 0;
    contended_grants = 0;
    max_wait = 0;
    requests_on = 1'b1;
    fill_locks = 1'b0;
    fill_one_row = 1'b0;
    fill_key = 0;
    host_manual = 1'b0;
    opt_budget = -1;
    hot_row = 1'b0;
    draining = 1'b0;
    p_direct = 3;
    opt_limit = 16;
    two_rows = 1'b0;
    late_failures = 0;
    pred_gone_hits = 0;
    pass_at_insert_hits = 0;
    pass_at_promote_hits = 0;
    join_pair_hits = 0;
    join_last = 1'b0;
    host_queued = 1'b0;
    host_queued_op = LockOpLock;
    host_queued_key = 0;
    acks_with_command_waiting = 0;
    turn_check = 1'b0;
    opt_lock_pushed_last = 1'b0;
    turn_due = 0;
    turn_checks = 0;
    host_refused = 0;
    drive_idle();
    model_reset();
    repeat (3) @(negedge clk);

    // first cycle after reset: a request on each pipe and a lock from each client
    rst_n = 1'b1;
    cycle++;
    p_req = 100;
    p_ready = 100;
    p_cmd = 100;
    hold_cycles = 100;
    drive_cycle();
    #1;
    observe();

    if (Shares) share_cases();
    else main_cases();

    if (late_failures != 0) begin
      $display("%0d directed cases failed", late_failures);
      $fatal(1);
    end
    $display("PASS %s", BenchName);
    $finish;
  end

endmodule

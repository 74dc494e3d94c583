module tb_mrb_rowlock;
  import mrb_pkg::*;

  localparam mrb_cfg_t Cfg = MrbDefaultCfg;
  localparam int NumClients = 2;
  localparam int NumSlots = Cfg.slots_per_pipe;
  localparam int AtOnce = 12;
  localparam int AgeLimit = 400;
  localparam int CycleLimit = 400000;

  logic clk;
  logic rst_n = 1'b0;

  logic lock_cmd_valid;
  lock_cmd_t lock_cmd;
  logic lock_cmd_ready;
  logic lock_ack;
  logic release_ack;
  logic opt_cmd_valid;
  lock_cmd_t opt_cmd;
  logic opt_cmd_ready;
  logic opt_lock_ack;
  logic opt_release_ack;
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
      .lock_ack       (lock_ack),
      .release_ack    (release_ack),
      .opt_cmd_valid  (opt_cmd_valid),
      .opt_cmd        (opt_cmd),
      .opt_cmd_ready  (opt_cmd_ready),
      .opt_lock_ack   (opt_lock_ack),
      .opt_release_ack(opt_release_ack),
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
    KeyFree,
    KeyLocking,
    KeyLocked,
    KeyReleasing
  } key_state_e;

  typedef enum {
    ClientIdle,
    ClientWaitLock,
    ClientWaitRelease
  } client_phase_e;

  tracked_t tracked[longint];
  longint undelivered[NumPorts][$];
  key_state_e key_state[longint];
  int last_release[longint];
  int park_balance[NumPorts][NumSlots];

  client_phase_e client_phase[NumClients];
  lock_cmd_t client_cmd[NumClients];
  logic client_offer[NumClients];
  int client_accept_cycle[NumClients];
  logic client_at_once[NumClients];
  int client_hold_until[NumClients];
  longint client_keys[NumClients][$];
  logic client_inval_seen[NumClients];
  logic client_done_seen[NumClients];
  int inval_owner = 0;

  logic inval_outstanding;
  int inval_done_at;
  logic inval_done_given;

  int seed;
  int cycle;
  longint next_id;
  int p_req;
  int p_ready;
  int p_cmd;
  int hold_cycles;
  int passed_count;
  int parked_count;
  int lock_count;
  logic requests_on;
  logic fill_locks;
  logic draining;
  logic [NumPorts-1:0] req_taken;

  task automatic fail(string reason);
    $display("FAIL tb_mrb_rowlock: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  function automatic longint key_of(table_t table_id, row_t row);
    return (longint'(table_id) << 32) | longint'(row);
  endfunction

  function automatic key_state_e state_of(longint key);
    return key_state.exists(key) ? key_state[key] : KeyFree;
  endfunction

  // host uses tables 0 and 1, the optimizer tables 2 and 3
  function automatic lock_cmd_t random_lock(int client);
    lock_cmd_t command;
    command.op = LockOpLock;
    command.table_id = table_t'(2 * client + $urandom_range(1));
    command.row = row_t'($urandom_range(5));
    return command;
  endfunction

  function automatic row_req_t random_request();
    row_req_t request;
    request = '0;
    request.slot = slot_t'($urandom_range(NumSlots - 1));
    request.seq = seq_t'($urandom());
    if ($urandom_range(4) != 0) begin
      request.table_id = table_t'($urandom_range(3));
      request.row = row_t'($urandom_range(5));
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
    next_id++;
    return request;
  endfunction

  task automatic model_reset();
    tracked.delete();
    key_state.delete();
    last_release.delete();
    for (int p = 0; p < NumPorts; p++) begin
      undelivered[p].delete();
      for (int s = 0; s < NumSlots; s++) park_balance[p][s] = 0;
    end
    for (int c = 0; c < NumClients; c++) begin
      client_phase[c] = ClientIdle;
      client_offer[c] = 1'b0;
      client_keys[c].delete();
      client_hold_until[c] = 0;
    end
    inval_outstanding = 1'b0;
    inval_done_given  = 1'b0;
  endtask

  task automatic drive_idle();
    lock_cmd_valid = 1'b0;
    lock_cmd = '0;
    opt_cmd_valid = 1'b0;
    opt_cmd = '0;
    req_valid = '0;
    req = '0;
    checked_ready = '0;
    delivered_valid = '0;
    delivered_epoch = '0;
    inval_ready = 1'b0;
    inval_done = 1'b0;
  endtask

  // stimulus for one cycle
  task automatic drive_cycle();
    for (int p = 0; p < NumPorts; p++) begin
      if (req_taken[p]) req_valid[p] = 1'b0;
      req_taken[p] = 1'b0;
      if (!req_valid[p] && requests_on && $urandom_range(99) < p_req) begin
        req_valid[p] = 1'b1;
        req[p] = random_request();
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

    // lock clients
    for (int c = 0; c < NumClients; c++) begin
      logic quiet;
      quiet = (draining || (fill_locks && c == 0)) && client_keys[c].size() == 0;
      if (client_phase[c] == ClientIdle && !client_offer[c] && cycle >= client_hold_until[c] &&
          !quiet && $urandom_range(
              99
          ) < p_cmd) begin
        lock_cmd_t command;
        if (fill_locks && c == 1) begin
          command.op = LockOpLock;
          command.table_id = 6'd2;
          command.row = row_t'(1000 + client_keys[c].size());
        end else if (client_keys[c].size() != 0 && ($urandom_range(
                1
            ) == 1 || fill_locks || draining)) begin
          int which;
          which = $urandom_range(client_keys[c].size() - 1);
          command.op = LockOpRelease;
          command.table_id = table_t'(client_keys[c][which] >> 32);
          command.row = row_t'(client_keys[c][which]);
        end else if ($urandom_range(7) == 0) begin
          command = random_lock(c);
          command.op = LockOpRelease;
        end else begin
          command = random_lock(c);
        end
        client_cmd[c]   = command;
        client_offer[c] = 1'b1;
      end
    end
    lock_cmd_valid = client_offer[0];
    lock_cmd = client_cmd[0];
    opt_cmd_valid = client_offer[1];
    opt_cmd = client_cmd[1];

    // cache side of the invalidation
    inval_ready = $urandom_range(2) != 0;
    inval_done = 1'b0;
    if (inval_outstanding && !inval_done_given && cycle >= inval_done_at) inval_done = 1'b1;
    if (!inval_outstanding && inval_valid && inval_ready && $urandom_range(4) == 0) begin
      inval_done = 1'b1;
    end
  endtask

  task automatic check_delivered_before(int client, longint key);
    foreach (tracked[id]) begin
      if (tracked[id].passed && !tracked[id].delivered) begin
        if (key_of(tracked[id].request.table_id, tracked[id].request.row) == key) begin
          fail("lock acknowledged while a request of its row is undelivered");
        end
        if (tracked[id].passed_cycle < client_accept_cycle[client]) begin
          fail("lock acknowledged before the older requests were delivered");
        end
      end
    end
  endtask

  // outputs and transfers of this cycle, after the inputs settle
  task automatic observe();
    logic [NumClients-1:0] lock_acks;
    logic [NumClients-1:0] release_acks;
    lock_acks = {opt_lock_ack, lock_ack};
    release_acks = {opt_release_ack, release_ack};

    if (hold_event != park_valid) fail("hold_event differs from park_valid");

    // acknowledges first: a release acknowledged now frees its row for this cycle
    for (int c = 0; c < NumClients; c++) begin
      longint key;
      key = key_of(client_cmd[c].table_id, client_cmd[c].row);
      if (lock_acks[c]) begin
        if (client_phase[c] != ClientWaitLock) fail("unexpected lock_ack");
        if (client_at_once[c] && cycle - client_accept_cycle[c] > AtOnce) begin
          fail("lock of a locked row not acknowledged at once");
        end
        if (!client_at_once[c]) check_delivered_before(c, key);
        if (state_of(key) != KeyLocked) client_keys[c].push_back(key);
        key_state[key] = KeyLocked;
        client_phase[c] = ClientIdle;
        client_hold_until[c] = cycle + $urandom_range(hold_cycles);
        lock_count++;
      end
      if (release_acks[c]) begin
        if (client_phase[c] != ClientWaitRelease) fail("unexpected release_ack");
        if (client_at_once[c]) begin
          if (cycle - client_accept_cycle[c] > AtOnce) fail("release of a free row not at once");
        end else begin
          if (!client_inval_seen[c] || !client_done_seen[c]) begin
            fail("release acknowledged before the invalidation completed");
          end
          key_state[key] = KeyFree;
          last_release[key] = cycle;
          foreach (client_keys[c][i]) begin
            if (client_keys[c][i] == key) begin
              client_keys[c].delete(i);
              break;
            end
          end
        end
        client_phase[c] = ClientIdle;
      end
    end

    // command handshakes
    for (int c = 0; c < NumClients; c++) begin
      logic   ready;
      longint key;
      ready = c == 0 ? lock_cmd_ready : opt_cmd_ready;
      key   = key_of(client_cmd[c].table_id, client_cmd[c].row);
      if (client_offer[c] && ready) begin
        client_offer[c] = 1'b0;
        client_accept_cycle[c] = cycle;
        client_inval_seen[c] = 1'b0;
        client_done_seen[c] = 1'b0;
        if (client_cmd[c].op == LockOpLock) begin
          client_phase[c]   = ClientWaitLock;
          client_at_once[c] = state_of(key) == KeyLocked;
          if (!client_at_once[c]) key_state[key] = KeyLocking;
        end else begin
          client_phase[c]   = ClientWaitRelease;
          client_at_once[c] = state_of(key) != KeyLocked;
          if (!client_at_once[c]) key_state[key] = KeyReleasing;
        end
      end
    end

    // invalidation
    if (inval_done && !inval_outstanding && !(inval_valid && inval_ready)) begin
      fail("testbench gave inval_done without a request");
    end
    if (inval_valid && inval_ready) begin
      int owner;
      longint key;
      key   = key_of(inval.table_id, inval.row);
      owner = -1;
      for (int c = 0; c < NumClients; c++) begin
        if (client_phase[c] == ClientWaitRelease && !client_at_once[c] && key_of(
                client_cmd[c].table_id, client_cmd[c].row
            ) == key) begin
          owner = c;
        end
      end
      if (owner < 0) fail("invalidation of a row nobody releases");
      client_inval_seen[owner] = 1'b1;
      client_done_seen[owner] = inval_done;
      inval_owner = owner;
      inval_outstanding = !inval_done;
      inval_done_given = inval_done;
      inval_done_at = cycle + $urandom_range(20);
    end else if (inval_done) begin
      client_done_seen[inval_owner] = 1'b1;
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
        key_state_e state;
        id = longint'(checked[p].addr);
        if (!tracked.exists(id)) fail("checked request never issued");
        if (tracked[id].passed) fail("request passed twice");
        if (tracked[id].pipe != p) fail("request changed pipe");
        expected = tracked[id].request;
        expected.epoch = checked[p].epoch;
        if (checked[p] != expected) fail("request payload changed");
        state = state_of(key_of(checked[p].table_id, checked[p].row));
        if (state == KeyLocked || state == KeyReleasing) fail("request of a locked row passed");
        tracked[id].passed = 1'b1;
        tracked[id].passed_cycle = cycle;
        tracked[id].epoch = checked[p].epoch;
        tracked[id].due = cycle + 1 + $urandom_range(40);
        undelivered[p].push_back(id);
        passed_count++;
      end
      if (park_valid[p]) begin
        park_balance[p][park_slot[p]]++;
        parked_count++;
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
          if (!tracked[id].passed && state_of(
                  key
              ) == KeyFree && cycle - since > AgeLimit * 100 / p_ready) begin
            fail("request not released after its row was unlocked");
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

  // stop new work, release every lock and wait for every request to drain
  task automatic drain_all();
    int guard;
    requests_on = 1'b0;
    fill_locks = 1'b0;
    draining = 1'b1;
    guard = 0;
    while (1) begin
      logic busy;
      busy = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        busy |= (req_valid[p] && !req_taken[p]) || undelivered[p].size() != 0;
      end
      for (int c = 0; c < NumClients; c++) begin
        busy |= client_phase[c] != ClientIdle || client_offer[c] || client_keys[c].size() != 0;
      end
      foreach (tracked[id]) busy |= !tracked[id].passed;
      if (!busy) break;
      guard++;
      if (guard > 20000) fail("requests or locks did not drain");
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

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    next_id = 1;
    passed_count = 0;
    parked_count = 0;
    lock_count = 0;
    requests_on = 1'b1;
    fill_locks = 1'b0;
    draining = 1'b0;
    drive_idle();
    model_reset();
    repeat (3) @(negedge clk);

    // first cycle after reset: a request on each pipe and a lock
    rst_n = 1'b1;
    cycle++;
    p_req = 100;
    p_ready = 100;
    p_cmd = 100;
    hold_cycles = 100;
    drive_cycle();
    #1;
    observe();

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

    // every lock entry taken by the optimizer; the host lock waits for a free entry
    fill_locks = 1'b1;
    p_cmd = 100;
    hold_cycles = 0;
    p_req = 60;
    p_ready = 80;
    while (client_keys[1].size() < Cfg.row_locks) run_cycles(1);
    fill_locks = 1'b0;
    p_cmd = 0;
    while (client_phase[0] != ClientIdle || client_offer[0] || client_phase[1] != ClientIdle ||
           client_offer[1]) begin
      run_cycles(1);
    end
    client_cmd[0]   = random_lock(0);
    client_offer[0] = 1'b1;
    run_cycles(200);
    if (client_phase[0] != ClientWaitLock) fail("host lock did not wait for a free entry");
    drain_all();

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

    $display("requests passed %0d, parked %0d, locks %0d", passed_count, parked_count, lock_count);
    if (parked_count < 100 || lock_count < 50) fail("too few holds or locks to be a test");
    $display("PASS tb_mrb_rowlock");
    $finish;
  end

endmodule

module mrb_rowlock_props
  import mrb_pkg::*;
  import mrb_rowlock_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter int unsigned HostSlots = 32,
    parameter int unsigned CountWidth = 16,
    parameter int unsigned LeaveSlack = 8,
    parameter int unsigned CommandBound = 4096,
    localparam int unsigned NumLocks = Cfg.row_locks,
    localparam int unsigned LockIdxWidth = $clog2(NumLocks)
) (
    input logic clk,
    input logic rst_n,
    input logic lock_cmd_valid,
    input lock_cmd_t lock_cmd,
    input logic lock_cmd_ready,
    input logic lock_cmd_full,
    input logic lock_ack,
    input logic release_ack,
    input logic opt_lock_valid,
    input opt_lock_cmd_t opt_lock,
    input logic opt_lock_ready,
    input logic opt_ack_valid,
    input opt_lock_ack_t opt_ack,
    input logic [NumPorts-1:0] req_valid,
    input row_req_t [NumPorts-1:0] req,
    input logic [NumPorts-1:0] req_ready,
    input logic [NumPorts-1:0] checked_valid,
    input row_req_t [NumPorts-1:0] checked,
    input logic [NumPorts-1:0] checked_ready,
    input logic [NumPorts-1:0] delivered_valid,
    input logic [NumPorts-1:0] delivered_epoch,
    input logic inval_valid,
    input logic inval_ready,
    input logic inval_done,
    input logic [NumPorts-1:0] token_pick,
    input logic [NumLocks-1:0] lock_blocking,
    input lock_key_t [NumLocks-1:0] lock_key,
    input logic lock_done_valid,
    input logic [LockIdxWidth-1:0] lock_done_idx
);

  localparam int unsigned NumTickets = Cfg.optim_rows;
  localparam int unsigned BudgetWidth = $clog2(CommandBound + 1);
  localparam int unsigned HostPickWidth = $clog2(HostSlots + 1);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [BudgetWidth-1:0] budget_t;

  typedef enum logic [1:0] {
    TicketIdle,
    TicketWaiting,
    TicketHeld,
    TicketReleasing
  } ticket_state_e;

  // host command in progress, and the rows the host holds
  logic host_take;
  logic host_lock_take;
  logic host_release_take;
  lock_key_t host_take_key;
  logic host_cmd_valid_q;
  lock_op_e host_cmd_op_q;
  lock_key_t host_cmd_key_q;
  logic [HostSlots-1:0] host_slot_valid_q;
  lock_key_t [HostSlots-1:0] host_slot_key_q;
  logic [HostSlots-1:0] host_slot_match;
  logic host_holds_cmd_key;
  logic host_new_grant;
  logic host_slot_free;
  logic [HostPickWidth-1:0] host_slot_pick;
  logic [HostSlots-1:0] host_leaving;

  // optimizer tickets
  ticket_state_e ticket_state_q[NumTickets];
  lock_key_t ticket_key_q[NumTickets];
  logic opt_take;
  logic opt_lock_take;
  logic opt_release_take;
  logic opt_grant;
  logic opt_release_done;
  logic [NumTickets-1:0] ticket_leaving;

  // requests handed out on checked and not yet delivered, per epoch, and whether each epoch has
  // been empty since the waiting lock was taken
  count_t [1:0] outstanding_q;
  count_t [1:0] outstanding_next;
  logic [1:0] epoch_empty;
  logic [1:0] host_empty_seen_q;
  logic [1:0] ticket_empty_seen_q[NumTickets];

  // the last request of each pipe handed out while followed, until its epoch count is zero
  logic [NumPorts-1:0] token_sent;
  lock_key_t [NumPorts-1:0] token_sent_key;
  logic [NumPorts-1:0] sent_valid_q;
  lock_key_t [NumPorts-1:0] sent_key_q;
  logic [NumPorts-1:0] sent_epoch_q;

  logic inval_open_q;
  logic host_wait_q;
  lock_cmd_t host_wait_cmd_q;
  logic opt_wait_q;
  opt_lock_cmd_t opt_wait_cmd_q;
  budget_t host_budget_q;
  budget_t opt_budget_q;

  // contract of the neighbours, which the formal harness assumes
  logic host_cmd_ok;
  logic opt_cmd_ok;
  logic delivered_ok;
  logic inval_done_ok;

  assign host_take = lock_cmd_valid && lock_cmd_ready;
  assign host_lock_take = host_take && lock_cmd.op == LockOpLock && !lock_cmd_full;
  assign host_release_take = host_take && lock_cmd.op == LockOpRelease;
  assign host_take_key = key_of(lock_cmd.table_id, lock_cmd.row);

  always_comb begin
    host_slot_free = 1'b0;
    host_slot_pick = '0;
    for (int s = HostSlots - 1; s >= 0; s--) begin
      host_slot_match[s] = host_slot_valid_q[s] && host_slot_key_q[s] == host_cmd_key_q;
      if (!host_slot_valid_q[s]) begin
        host_slot_free = 1'b1;
        host_slot_pick = HostPickWidth'(s);
      end
    end
    host_holds_cmd_key = host_slot_match != '0;
    host_new_grant = lock_ack && !host_holds_cmd_key;
    host_leaving = release_ack ? host_slot_match : '0;
  end

  assign opt_take = opt_lock_valid && opt_lock_ready;
  assign opt_lock_take = opt_take && opt_lock.op == LockOpLock;
  assign opt_release_take = opt_take && opt_lock.op == LockOpRelease;
  assign opt_grant = opt_ack_valid && opt_ack.op == LockOpLock;
  assign opt_release_done = opt_ack_valid && opt_ack.op == LockOpRelease;

  always_comb begin
    for (int t = 0; t < NumTickets; t++) begin
      ticket_leaving[t] = opt_release_done && opt_ack.ticket == opt_ticket_t'(t);
    end
  end

  lock_key_t opt_grant_key;
  logic [1:0] opt_empty_seen;

  assign opt_grant_key  = ticket_key_q[opt_ack.ticket];
  assign opt_empty_seen = ticket_empty_seen_q[opt_ack.ticket] | epoch_empty;

  // A row is held from its lock acknowledge until its release acknowledge, that cycle
  // excluded. A lock being granted is still waiting, and a relock by the host holds no more.
  function automatic logic held(input lock_key_t key);
    logic found;
    found = 1'b0;
    for (int s = 0; s < HostSlots; s++) begin
      if (host_slot_valid_q[s] && !host_leaving[s] && host_slot_key_q[s] == key) found = 1'b1;
    end
    for (int t = 0; t < NumTickets; t++) begin
      if ((ticket_state_q[t] == TicketHeld || ticket_state_q[t] == TicketReleasing) &&
          !ticket_leaving[t] && ticket_key_q[t] == key) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  always_comb begin
    epoch_empty[0] = outstanding_q[0] == '0;
    epoch_empty[1] = outstanding_q[1] == '0;
  end

  function automatic logic sent_open(input lock_key_t key);
    logic found;
    found = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (sent_valid_q[p] && !epoch_empty[sent_epoch_q[p]] && sent_key_q[p] == key) found = 1'b1;
    end
    return found;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid_q <= '0;
      sent_key_q   <= '0;
      sent_epoch_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (token_sent[p]) begin
          sent_valid_q[p] <= 1'b1;
          sent_key_q[p]   <= token_sent_key[p];
          sent_epoch_q[p] <= checked[p].epoch;
        end else if (epoch_empty[sent_epoch_q[p]]) begin
          sent_valid_q[p] <= 1'b0;
        end
      end
    end
  end

  // requests in flight per epoch
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      outstanding_next[e] = outstanding_q[e];
      for (int p = 0; p < NumPorts; p++) begin
        outstanding_next[e] = outstanding_next[e] +
            count_t'(checked_valid[p] && checked_ready[p] && checked[p].epoch == 1'(e)) -
            count_t'(delivered_valid[p] && delivered_epoch[p] == 1'(e));
      end
    end
  end

  always_comb begin
    count_t [1:0] delivered;
    delivered = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (delivered_valid[p]) delivered[delivered_epoch[p]] = delivered[delivered_epoch[p]] + 1'b1;
    end
    delivered_ok = delivered[0] <= outstanding_q[0] && delivered[1] <= outstanding_q[1];
    inval_done_ok = !inval_done || inval_open_q || inval_valid && inval_ready;
    host_cmd_ok = (!host_wait_q || lock_cmd_valid && lock_cmd == host_wait_cmd_q) &&
        (!lock_cmd_valid || lock_cmd.op == LockOpLock || lock_cmd.op == LockOpRelease);
    opt_cmd_ok = (!opt_wait_q || opt_lock_valid && opt_lock == opt_wait_cmd_q) &&
        (!opt_lock_valid || 32'(opt_lock.ticket) < NumTickets &&
         (opt_lock.op == LockOpLock && ticket_state_q[opt_lock.ticket] == TicketIdle ||
          opt_lock.op == LockOpRelease && ticket_state_q[opt_lock.ticket] == TicketHeld ||
          opt_wait_q));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_cmd_valid_q <= 1'b0;
      host_cmd_op_q <= LockOpLock;
      host_cmd_key_q <= '0;
      host_slot_valid_q <= '0;
      host_slot_key_q <= '0;
      host_empty_seen_q <= '0;
      outstanding_q <= '0;
      inval_open_q <= 1'b0;
      host_wait_q <= 1'b0;
      host_wait_cmd_q <= '0;
      opt_wait_q <= 1'b0;
      opt_wait_cmd_q <= '0;
      host_budget_q <= budget_t'(CommandBound);
      opt_budget_q <= budget_t'(CommandBound);
      for (int t = 0; t < NumTickets; t++) begin
        ticket_state_q[t] <= TicketIdle;
        ticket_key_q[t] <= '0;
        ticket_empty_seen_q[t] <= '0;
      end
    end else begin
      // host
      if (host_lock_take || host_release_take) begin
        host_cmd_valid_q <= 1'b1;
        host_cmd_op_q <= lock_cmd.op;
        host_cmd_key_q <= host_take_key;
      end else if (lock_ack || release_ack) begin
        host_cmd_valid_q <= 1'b0;
      end
      host_empty_seen_q <= host_lock_take ? epoch_empty : host_empty_seen_q | epoch_empty;
      host_slot_valid_q <= (host_slot_valid_q & ~host_leaving) |
          (host_new_grant ? HostSlots'(1) << host_slot_pick : '0);
      if (host_new_grant) host_slot_key_q[host_slot_pick] <= host_cmd_key_q;

      // optimizer
      for (int t = 0; t < NumTickets; t++) begin
        ticket_empty_seen_q[t] <= ticket_empty_seen_q[t] | epoch_empty;
      end
      if (opt_lock_take) begin
        ticket_state_q[opt_lock.ticket] <= TicketWaiting;
        ticket_key_q[opt_lock.ticket] <= key_of(opt_lock.table_id, opt_lock.row);
        ticket_empty_seen_q[opt_lock.ticket] <= epoch_empty;
      end
      if (opt_release_take) ticket_state_q[opt_lock.ticket] <= TicketReleasing;
      if (opt_grant) ticket_state_q[opt_ack.ticket] <= TicketHeld;
      if (opt_release_done) ticket_state_q[opt_ack.ticket] <= TicketIdle;

      outstanding_q <= outstanding_next;

      // a command is held until it is taken
      host_wait_q <= lock_cmd_valid && !lock_cmd_ready;
      host_wait_cmd_q <= lock_cmd;
      opt_wait_q <= opt_lock_valid && !opt_lock_ready;
      opt_wait_cmd_q <= opt_lock;

      if (inval_done) inval_open_q <= 1'b0;
      else if (inval_valid && inval_ready) inval_open_q <= 1'b1;

      // commands wait for lock_cmd_ready while no host command is in progress
      if (!lock_cmd_valid || host_cmd_valid_q || lock_cmd_ready) begin
        host_budget_q <= budget_t'(CommandBound);
      end else if (host_budget_q != '0) begin
        host_budget_q <= host_budget_q - 1'b1;
      end
      if (!opt_lock_valid || opt_lock_ready) begin
        opt_budget_q <= budget_t'(CommandBound);
      end else if (opt_budget_q != '0) begin
        opt_budget_q <= opt_budget_q - 1'b1;
      end
    end
  end

  // One request per pipe is followed at a time, one accepted with token_pick after the last has
  // left.
  for (genvar p = 0; p < NumPorts; p++) begin : g_pipe
    logic accept;
    logic depart;
    logic token_depart;
    logic token_inside_q;
    row_req_t token_q;
    lock_key_t token_key;
    logic key_locked;
    count_t held_q;
    count_t budget_q;
    lock_key_t checked_key;
    logic token_new_q;
    logic [NumLocks-1:0] wait_locks_q;
    logic [NumLocks-1:0] locks_done;

    function automatic logic same_request(input row_req_t a, input row_req_t b);
      row_req_t left;
      row_req_t right;
      left = a;
      right = b;
      left.epoch = 1'b0;
      right.epoch = 1'b0;
      return left == right;
    endfunction

    assign accept = req_valid[p] && req_ready[p];
    assign depart = checked_valid[p] && checked_ready[p];
    assign token_depart = depart && token_inside_q && same_request(checked[p], token_q);
    assign token_key = key_of(token_q.table_id, token_q.row);
    assign checked_key = key_of(checked[p].table_id, checked[p].row);
    assign token_sent[p] = token_depart && !token_q.direct;
    assign token_sent_key[p] = token_key;

    always_comb begin
      locks_done = '0;
      if (lock_done_valid) locks_done[lock_done_idx] = 1'b1;
    end

    // a lock of the token's row taken, acknowledged or being released
    always_comb begin
      key_locked = host_cmd_valid_q && host_cmd_key_q == token_key;
      for (int s = 0; s < HostSlots; s++) begin
        if (host_slot_valid_q[s] && host_slot_key_q[s] == token_key) key_locked = 1'b1;
      end
      for (int t = 0; t < NumTickets; t++) begin
        if (ticket_state_q[t] != TicketIdle && ticket_key_q[t] == token_key) key_locked = 1'b1;
      end
      key_locked = key_locked && !token_q.direct;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        token_inside_q <= 1'b0;
        token_q <= '0;
        token_new_q <= 1'b0;
        wait_locks_q <= '0;
        held_q <= '0;
        budget_q <= '0;
      end else begin
        token_new_q <= 1'b0;
        if (token_depart) begin
          token_inside_q <= 1'b0;
        end else if (!token_inside_q && accept && token_pick[p]) begin
          token_inside_q <= 1'b1;
          token_q <= req[p];
          token_new_q <= 1'b1;
        end

        // the blocking locks of the token's row as its first check sees them, each until its release
        if (token_new_q) begin
          for (int i = 0; i < NumLocks; i++) begin
            wait_locks_q[i] <= lock_blocking[i] && lock_key[i] == token_key && !token_q.direct &&
                !locks_done[i];
          end
        end else begin
          wait_locks_q <= wait_locks_q & ~locks_done;
        end
        held_q <= held_q + count_t'(accept) - count_t'(depart);

        // the token leaves within a budget of the requests its pipe holds once its row is free
        if (!token_inside_q || key_locked) begin
          budget_q <= held_q + count_t'(LeaveSlack);
        end else if (checked_ready[p] && budget_q != '0) begin
          budget_q <= budget_q - 1'b1;
        end
      end
    end

    mrb_rowlock_held_no_pass :
    assert property (@(posedge clk) disable iff (!rst_n)
        !depart || checked[p].direct || !held(checked_key));
    mrb_rowlock_blocked_no_pass :
    assert property (@(posedge clk) disable iff (!rst_n) !token_depart || wait_locks_q == '0);
    mrb_rowlock_leave_bound :
    assert property (@(posedge clk) disable iff (!rst_n) !token_inside_q || budget_q != '0);
    mrb_rowlock_no_phantom :
    assert property (@(posedge clk) disable iff (!rst_n) !depart || held_q != '0);
  end

  mrb_rowlock_one_holder_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      !host_new_grant || !held(host_cmd_key_q) && host_slot_free &&
      !(opt_grant && opt_grant_key == host_cmd_key_q));
  mrb_rowlock_one_holder_opt :
  assert property (@(posedge clk) disable iff (!rst_n) !opt_grant || !held(opt_grant_key));
  mrb_rowlock_drained_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      !host_new_grant || (host_empty_seen_q | epoch_empty) == 2'b11 && !sent_open(host_cmd_key_q));
  mrb_rowlock_drained_opt :
  assert property (@(posedge clk) disable iff (!rst_n)
      !opt_grant || opt_empty_seen == 2'b11 && !sent_open(opt_grant_key));
  mrb_rowlock_host_bound :
  assert property (@(posedge clk) disable iff (!rst_n) host_budget_q != '0);
  mrb_rowlock_opt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) opt_budget_q != '0);
  mrb_rowlock_host_ack_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lock_ack && !release_ack || host_cmd_valid_q && !(lock_ack && release_ack) &&
      (lock_ack ? host_cmd_op_q == LockOpLock : host_cmd_op_q == LockOpRelease));
  mrb_rowlock_opt_ack_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !opt_ack_valid || 32'(opt_ack.ticket) < NumTickets &&
      (opt_ack.op == LockOpLock && ticket_state_q[opt_ack.ticket] == TicketWaiting ||
       opt_ack.op == LockOpRelease && ticket_state_q[opt_ack.ticket] == TicketReleasing));
  mrb_rowlock_host_contract :
  assert property (@(posedge clk) disable iff (!rst_n) host_cmd_ok);
  mrb_rowlock_opt_contract :
  assert property (@(posedge clk) disable iff (!rst_n) opt_cmd_ok);
  mrb_rowlock_delivered_contract :
  assert property (@(posedge clk) disable iff (!rst_n) delivered_ok);
  mrb_rowlock_inval_contract :
  assert property (@(posedge clk) disable iff (!rst_n) inval_done_ok);

endmodule

module mrb_rowlock
  import mrb_pkg::*;
  import mrb_rowlock_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter int unsigned HostLocks = 32
) (
    input logic clk,
    input logic rst_n,
    input logic lock_cmd_valid,
    input lock_cmd_t lock_cmd,
    output logic lock_cmd_ready,
    output logic lock_cmd_full,
    output logic lock_ack,
    output logic release_ack,
    input logic opt_lock_valid,
    input opt_lock_cmd_t opt_lock,
    output logic opt_lock_ready,
    output logic opt_ack_valid,
    output opt_lock_ack_t opt_ack,
    input logic [NumPorts-1:0] req_valid,
    input row_req_t [NumPorts-1:0] req,
    output logic [NumPorts-1:0] req_ready,
    output logic [NumPorts-1:0] checked_valid,
    output row_req_t [NumPorts-1:0] checked,
    input logic [NumPorts-1:0] checked_ready,
    output logic [NumPorts-1:0] park_valid,
    output slot_t [NumPorts-1:0] park_slot,
    output logic [NumPorts-1:0] unpark_valid,
    output slot_t [NumPorts-1:0] unpark_slot,
    input logic [NumPorts-1:0] delivered_valid,
    input logic [NumPorts-1:0] delivered_epoch,
    output logic inval_valid,
    output row_inval_t inval,
    input logic inval_ready,
    input logic inval_done,
    output logic [NumPorts-1:0] hold_event
);

  localparam int unsigned NumLocks = Cfg.row_locks;
  localparam int unsigned NumHold = Cfg.hold_entries;
  localparam int unsigned NumTickets = Cfg.optim_rows;
  localparam int unsigned LockIdxWidth = $clog2(NumLocks);
  localparam int unsigned ParkCountWidth = $clog2(NumHold + 1);
  localparam int unsigned OrderDepth = NumTickets + 1;
  localparam int unsigned ShareWidth = $clog2(NumLocks + 1);

  typedef logic [LockIdxWidth-1:0] lock_idx_t;
  typedef logic [ParkCountWidth-1:0] park_count_t;
  typedef logic [NumLocks-1:0] lock_mask_t;
  typedef logic [$clog2(OrderDepth+1)-1:0] void_count_t;
  typedef logic [ShareWidth-1:0] share_t;


  typedef enum logic [1:0] {
    HostIdle,
    HostLock,
    HostRelease,
    HostProbe
  } host_state_e;

  logic active_q;

  // lock entries; a key has at most one blocking entry, its oldest, and the
  // others wait behind it in a chain of predecessors
  lock_mask_t entry_valid_q;
  lock_mask_t entry_blocking_q;
  lock_mask_t entry_ghost_q;
  lock_mask_t entry_drained_q;
  lock_mask_t entry_acked_q;
  lock_mask_t entry_host_q;
  lock_mask_t entry_tail_q;
  lock_mask_t entry_pred_valid_q;
  lock_mask_t entry_release_q;
  lock_key_t [NumLocks-1:0] entry_key_q;
  opt_ticket_t entry_ticket_q[NumLocks];
  lock_idx_t entry_pred_q[NumLocks];
  park_count_t entry_parked_q[NumLocks];
  lock_idx_t ticket_entry_q[NumTickets];

  lock_mask_t free_mask;
  lock_mask_t promote_mask;
  lock_mask_t insert_mask;
  lock_mask_t join_mask;
  logic insert_fire;
  lock_idx_t insert_idx;
  lock_key_t insert_key;
  logic vacant_found;
  lock_idx_t vacant_idx;

  // request check
  logic [NumPorts-1:0] held_valid;
  logic [NumPorts-1:0] park_fire;
  lock_idx_t [NumPorts-1:0] park_lock;
  logic [NumPorts-1:0] leave_valid;
  lock_idx_t [NumPorts-1:0] leave_lock;

  // epochs
  logic epoch_q;
  logic [1:0] epoch_empty;
  logic drain_active_q;
  lock_mask_t group_now_q;
  lock_mask_t group_next_q;
  logic drain_done;
  logic flip;

  // command intake
  host_state_e host_state_q;
  lock_key_t host_key_q;
  logic host_looked_q;
  logic host_probe;
  logic host_probe_done;
  logic ack_cycle;
  logic host_place;
  logic host_released;
  share_t host_held;
  share_t opt_held;
  share_t entries_held;
  logic host_lock_valid;
  logic host_place_ready;
  logic [1:0] engine_inserts;
  logic entry_room;
  logic host_room;
  logic host_accept;
  logic opt_accept;
  logic order_pop_valid;
  order_t order_head;
  logic order_pop;

  // lock engine: key read, lookup, decide
  logic host_lookup;
  logic host_in_engine;
  logic host_issue;
  logic order_issue;
  logic skip_void;
  void_count_t void_count_q;
  lock_key_t key_rdata;
  logic key_read;
  logic read_valid_q;
  order_t read_order_q;
  logic lookup_valid_q;
  logic lookup_host_q;
  order_t lookup_order_q;
  lock_key_t lookup_key_q;
  lock_mask_t lookup_tail;
  lock_mask_t lookup_own;
  lock_idx_t lookup_tail_idx;
  lock_idx_t lookup_own_idx;
  logic decide_valid_q;
  logic decide_host_q;
  order_t decide_order_q;
  lock_key_t decide_key_q;
  logic tail_hit_q;
  lock_idx_t tail_idx_q;
  logic own_hit_q;
  lock_idx_t own_idx_q;
  logic last_insert_q;
  lock_idx_t last_insert_idx_q;
  lock_key_t last_insert_key_q;
  logic tail_bypass;
  lock_idx_t decide_tail_idx;
  logic decide_pred;

  // release done at the cache
  logic done_valid;
  lock_idx_t done_idx;

  // acknowledges
  lock_mask_t grant_pending;
  logic grant_any;
  lock_idx_t grant_idx;
  logic grant_fire;
  logic release_ack_fire;
  logic lock_ack_q;
  logic release_ack_q;
  logic opt_ack_valid_q;
  opt_lock_ack_t opt_ack_q;

  // commands: locks take a place in request order, releases name their entry
  assign host_lock_valid = lock_cmd_valid && host_state_q == HostIdle && lock_cmd.op == LockOpLock;

  // the register file gives an acknowledge priority over the clear that a new
  // command makes, so no command is taken in an acknowledge cycle
  assign ack_cycle = lock_ack_q || release_ack_q;

  // At the host share a lock is compared before it is taken. A relock of a row
  // the host holds is taken and acknowledged, and a lock of any other row is
  // taken as refused, with no place in order.
  assign host_probe = active_q && lock_cmd_valid && host_state_q == HostIdle &&
      lock_cmd.op == LockOpLock && !host_room;
  assign host_probe_done = decide_valid_q && decide_host_q && host_state_q == HostProbe;

  assign lock_cmd_ready = active_q && !ack_cycle &&
      ((host_state_q == HostIdle &&
        (lock_cmd.op != LockOpLock ||
         host_place_ready)) ||
       host_probe_done);
  assign lock_cmd_full = lock_cmd_ready && host_probe_done && !own_hit_q;
  assign host_accept = lock_cmd_valid && lock_cmd_ready && host_state_q == HostIdle;
  assign host_place = host_accept && lock_cmd.op == LockOpLock;
  assign opt_accept = opt_lock_valid && opt_lock_ready;

  assign host_released = done_valid && entry_host_q[done_idx];
  assign engine_inserts = 2'(read_valid_q) + 2'(lookup_valid_q && !lookup_host_q) +
      2'(decide_valid_q && !decide_host_q);

  mrb_rowlock_order #(
      .Cfg      (Cfg),
      .HostLocks(HostLocks)
  ) u_order (
      .clk             (clk),
      .rst_n           (rst_n),
      .active          (active_q),
      .host_lock_valid (host_lock_valid),
      .host_hold       (ack_cycle),
      .host_place      (host_place),
      .host_room       (host_room),
      .host_place_ready(host_place_ready),
      .void_count      (void_count_q),
      .void_skip       (skip_void),
      .host_released   (host_released),
      .opt_lock_valid  (opt_lock_valid),
      .opt_lock        (opt_lock),
      .opt_lock_ready  (opt_lock_ready),
      .free_mask       (free_mask),
      .entry_host      (entry_host_q),
      .insert_fire     (insert_fire),
      .engine_inserts  (engine_inserts),
      .entry_room      (entry_room),
      .order_valid     (order_pop_valid),
      .order_head      (order_head),
      .order_pop       (order_pop),
      .key_read        (key_read),
      .key_rdata       (key_rdata),
      .host_held       (host_held),
      .opt_held        (opt_held),
      .entries_held    (entries_held)
  );

  mrb_prio_enc #(
      .Width(NumLocks)
  ) u_vacant (
      .request    (~entry_valid_q),
      .grant      (),
      .grant_index(vacant_idx),
      .grant_valid(vacant_found),
      .above      ()
  );

  // lookup of the engine's key: the newest entry of the key and a host lock of it
  always_comb begin
    for (int i = 0; i < NumLocks; i++) begin
      logic hit;
      hit = entry_valid_q[i] && entry_key_q[i] == lookup_key_q;
      lookup_tail[i] = hit && entry_tail_q[i];
      lookup_own[i] = hit && entry_host_q[i] && !entry_ghost_q[i] && !entry_release_q[i];
    end
  end

  mrb_prio_enc #(
      .Width(NumLocks)
  ) u_tail (
      .request    (lookup_tail),
      .grant      (),
      .grant_index(lookup_tail_idx),
      .grant_valid(),
      .above      ()
  );

  mrb_prio_enc #(
      .Width(NumLocks)
  ) u_own (
      .request    (lookup_own),
      .grant      (),
      .grant_index(lookup_own_idx),
      .grant_valid(),
      .above      ()
  );

  // a host command is looked up ahead of the locks in order, so a lock of a row
  // the host holds is acknowledged at once and its place in order is skipped
  assign host_lookup = host_state_q != HostIdle && !host_looked_q;
  assign host_in_engine = (lookup_valid_q && lookup_host_q) || (decide_valid_q && decide_host_q);

  // the lookup waits for an empty engine and holds the order queue until it
  // decides, so the void count is current when its own place reaches the head
  assign host_issue = host_lookup && !read_valid_q && !lookup_valid_q && !decide_valid_q;
  assign skip_void = !host_lookup && !host_in_engine && order_pop_valid && order_head.host &&
      void_count_q != '0;
  assign order_issue = !host_lookup && !host_in_engine && order_pop_valid && !skip_void &&
      entry_room;
  assign key_read = order_issue && !order_head.host;
  assign order_pop = order_issue || skip_void;

  // a lock decided in the previous cycle was inserted while this one was
  // looked up, so it is the tail of the key when the keys match
  assign tail_bypass = last_insert_q && last_insert_key_q == decide_key_q;
  assign decide_tail_idx = tail_bypass ? last_insert_idx_q : tail_idx_q;

  // the tail seen at lookup is still the tail unless it was freed since, and
  // then no entry of the key is left because entries of one key free in order
  assign decide_pred = tail_bypass ||
      (tail_hit_q && entry_valid_q[tail_idx_q] && !free_mask[tail_idx_q]);
  assign insert_fire = decide_valid_q && !decide_host_q && vacant_found;
  assign insert_idx = vacant_idx;
  assign insert_key = decide_key_q;

  // table changes this cycle
  always_comb begin
    for (int i = 0; i < NumLocks; i++) begin
      free_mask[i] = entry_valid_q[i] && entry_ghost_q[i] && entry_parked_q[i] == '0;
    end
  end

  always_comb begin
    insert_mask = '0;
    if (insert_fire) insert_mask[insert_idx] = 1'b1;
    for (int i = 0; i < NumLocks; i++) begin
      promote_mask[i] = entry_valid_q[i] && entry_pred_valid_q[i] && free_mask[entry_pred_q[i]];
    end
    join_mask = promote_mask | (insert_fire && !decide_pred ? insert_mask : '0);
  end

  mrb_rowlock_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .active         (active_q),
      .epoch          (epoch_q),
      .req_valid      (req_valid),
      .req            (req),
      .req_ready      (req_ready),
      .checked_valid  (checked_valid),
      .checked        (checked),
      .checked_ready  (checked_ready),
      .held_valid     (held_valid),
      .park_valid     (park_valid),
      .park_slot      (park_slot),
      .unpark_valid   (unpark_valid),
      .unpark_slot    (unpark_slot),
      .delivered_valid(delivered_valid),
      .delivered_epoch(delivered_epoch),
      .entry_valid    (entry_valid_q),
      .entry_blocking (entry_blocking_q),
      .entry_key      (entry_key_q),
      .free_mask      (free_mask),
      .insert_mask    (insert_mask),
      .insert_key     (insert_key),
      .unblock_valid  (done_valid),
      .unblock_idx    (done_idx),
      .park_fire      (park_fire),
      .park_lock      (park_lock),
      .leave_valid    (leave_valid),
      .leave_lock     (leave_lock),
      .epoch_empty    (epoch_empty)
  );

  assign hold_event = held_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // drain of the older epoch; entries that start blocking meanwhile wait for the next flip
  assign drain_done = drain_active_q && epoch_empty[!epoch_q];
  assign flip = (drain_done && group_next_q != '0) ||
      (join_mask != '0 && (!drain_active_q || (drain_done && group_next_q == '0)));

  // acknowledges: a release goes first, grants one per cycle
  assign grant_pending = entry_valid_q & entry_blocking_q & entry_drained_q & ~entry_acked_q;
  assign grant_any = grant_pending != '0;

  mrb_prio_enc #(
      .Width(NumLocks)
  ) u_grant (
      .request    (grant_pending),
      .grant      (),
      .grant_index(grant_idx),
      .grant_valid(),
      .above      ()
  );
  assign release_ack_fire = done_valid;
  assign grant_fire = grant_any && (entry_host_q[grant_idx] || !release_ack_fire ||
                                    entry_host_q[done_idx]);

  // release: invalidate, stop blocking, then free once the held requests have re-entered
  mrb_rowlock_release #(
      .Cfg(Cfg)
  ) u_release (
      .clk        (clk),
      .rst_n      (rst_n),
      .release_req(entry_release_q),
      .entry_key  (entry_key_q),
      .entry_held (entry_blocking_q & entry_acked_q),
      .inval_valid(inval_valid),
      .inval      (inval),
      .inval_ready(inval_ready),
      .inval_done (inval_done),
      .done_valid (done_valid),
      .done_idx   (done_idx)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state_q       <= HostIdle;
      host_key_q         <= '0;
      host_looked_q      <= 1'b0;
      void_count_q       <= '0;
      read_valid_q       <= 1'b0;
      read_order_q       <= '0;
      lookup_valid_q     <= 1'b0;
      lookup_host_q      <= 1'b0;
      lookup_order_q     <= '0;
      lookup_key_q       <= '0;
      decide_valid_q     <= 1'b0;
      decide_host_q      <= 1'b0;
      decide_order_q     <= '0;
      decide_key_q       <= '0;
      tail_hit_q         <= 1'b0;
      tail_idx_q         <= '0;
      own_hit_q          <= 1'b0;
      own_idx_q          <= '0;
      last_insert_q      <= 1'b0;
      last_insert_idx_q  <= '0;
      last_insert_key_q  <= '0;
      lock_ack_q         <= 1'b0;
      release_ack_q      <= 1'b0;
      opt_ack_valid_q    <= 1'b0;
      opt_ack_q          <= '0;
      epoch_q            <= 1'b0;
      drain_active_q     <= 1'b0;
      group_now_q        <= '0;
      group_next_q       <= '0;
      entry_valid_q      <= '0;
      entry_blocking_q   <= '0;
      entry_ghost_q      <= '0;
      entry_drained_q    <= '0;
      entry_acked_q      <= '0;
      entry_host_q       <= '0;
      entry_tail_q       <= '0;
      entry_pred_valid_q <= '0;
      entry_release_q    <= '0;
      for (int i = 0; i < NumLocks; i++) begin
        entry_key_q[i]    <= '0;
        entry_ticket_q[i] <= '0;
        entry_pred_q[i]   <= '0;
        entry_parked_q[i] <= '0;
      end
      for (int t = 0; t < NumTickets; t++) ticket_entry_q[t] <= '0;
    end else begin
      lock_ack_q      <= 1'b0;
      release_ack_q   <= 1'b0;
      opt_ack_valid_q <= 1'b0;

      // intake
      if (host_accept) begin
        host_state_q  <= lock_cmd.op == LockOpLock ? HostLock : HostRelease;
        host_key_q    <= key_of(lock_cmd.table_id, lock_cmd.row);
        host_looked_q <= 1'b0;
      end
      if (host_probe) begin
        host_state_q  <= HostProbe;
        host_key_q    <= key_of(lock_cmd.table_id, lock_cmd.row);
        host_looked_q <= 1'b0;
      end
      if (opt_accept && opt_lock.op == LockOpRelease) begin
        entry_release_q[ticket_entry_q[opt_lock.ticket]] <= 1'b1;
      end

      // lock engine
      void_count_q <= void_count_q - void_count_t'(skip_void) +
          void_count_t'(decide_valid_q && decide_host_q && host_state_q == HostLock && own_hit_q);
      if (host_issue) host_looked_q <= 1'b1;

      read_valid_q <= order_issue;
      if (order_issue) read_order_q <= order_head;

      lookup_valid_q <= read_valid_q || host_issue;
      lookup_host_q  <= host_issue;
      if (host_issue) begin
        lookup_key_q <= host_key_q;
      end else if (read_valid_q) begin
        lookup_order_q <= read_order_q;
        lookup_key_q   <= read_order_q.host ? host_key_q : key_rdata;
      end

      decide_valid_q    <= lookup_valid_q;
      decide_host_q     <= lookup_host_q;
      decide_order_q    <= lookup_order_q;
      decide_key_q      <= lookup_key_q;
      tail_hit_q        <= lookup_tail != '0;
      tail_idx_q        <= lookup_tail_idx;
      own_hit_q         <= lookup_own != '0;
      own_idx_q         <= lookup_own_idx;

      last_insert_q     <= insert_fire;
      last_insert_idx_q <= insert_idx;
      last_insert_key_q <= insert_key;

      if (decide_valid_q && decide_host_q) begin
        if (host_state_q == HostRelease) begin
          if (own_hit_q) begin
            entry_release_q[own_idx_q] <= 1'b1;
          end else begin
            release_ack_q <= 1'b1;
            host_state_q  <= HostIdle;
          end
        end else if (host_state_q == HostProbe) begin
          lock_ack_q   <= own_hit_q && lock_cmd_ready;
          host_state_q <= HostIdle;
        end else if (own_hit_q) begin
          lock_ack_q   <= 1'b1;
          host_state_q <= HostIdle;
        end
      end

      // insert
      if (insert_fire) begin
        entry_valid_q[insert_idx]      <= 1'b1;
        entry_key_q[insert_idx]        <= insert_key;
        entry_host_q[insert_idx]       <= decide_order_q.host;
        entry_ticket_q[insert_idx]     <= decide_order_q.ticket;
        entry_ghost_q[insert_idx]      <= 1'b0;
        entry_drained_q[insert_idx]    <= 1'b0;
        entry_acked_q[insert_idx]      <= 1'b0;
        entry_release_q[insert_idx]    <= 1'b0;
        entry_tail_q[insert_idx]       <= 1'b1;
        entry_blocking_q[insert_idx]   <= !decide_pred;
        entry_pred_valid_q[insert_idx] <= decide_pred;
        entry_pred_q[insert_idx]       <= decide_tail_idx;
        if (decide_pred) entry_tail_q[decide_tail_idx] <= 1'b0;
        if (!decide_order_q.host) ticket_entry_q[decide_order_q.ticket] <= insert_idx;
      end

      // promotion when the predecessor is freed, and frees
      for (int i = 0; i < NumLocks; i++) begin
        if (promote_mask[i]) begin
          entry_blocking_q[i]   <= 1'b1;
          entry_pred_valid_q[i] <= 1'b0;
        end
        if (free_mask[i]) begin
          entry_valid_q[i] <= 1'b0;
          entry_ghost_q[i] <= 1'b0;
          entry_tail_q[i]  <= 1'b0;
        end
        entry_parked_q[i] <= entry_parked_q[i] +
            park_count_t'(park_fire[0] && park_lock[0] == lock_idx_t'(i)) +
            park_count_t'(park_fire[1] && park_lock[1] == lock_idx_t'(i)) -
            park_count_t'(leave_valid[0] && leave_lock[0] == lock_idx_t'(i)) -
            park_count_t'(leave_valid[1] && leave_lock[1] == lock_idx_t'(i));
      end

      // epoch groups
      if (flip) epoch_q <= !epoch_q;
      if (drain_done) begin
        entry_drained_q <= (entry_drained_q | group_now_q) & ~insert_mask;
        group_now_q     <= group_next_q | join_mask;
        group_next_q    <= '0;
        drain_active_q  <= (group_next_q | join_mask) != '0;
      end else if (join_mask != '0) begin
        if (!drain_active_q) begin
          group_now_q    <= join_mask;
          drain_active_q <= 1'b1;
        end else begin
          group_next_q <= group_next_q | join_mask;
        end
      end

      // grants
      if (grant_fire) begin
        entry_acked_q[grant_idx] <= 1'b1;
        if (entry_host_q[grant_idx]) begin
          lock_ack_q   <= 1'b1;
          host_state_q <= HostIdle;
        end else begin
          opt_ack_valid_q <= 1'b1;
          opt_ack_q       <= '{op: LockOpLock, ticket: entry_ticket_q[grant_idx]};
        end
      end

      // release done
      if (done_valid) begin
        entry_release_q[done_idx]  <= 1'b0;
        entry_blocking_q[done_idx] <= 1'b0;
        entry_ghost_q[done_idx]    <= 1'b1;
        if (entry_host_q[done_idx]) begin
          release_ack_q <= 1'b1;
          host_state_q  <= HostIdle;
        end else begin
          opt_ack_valid_q <= 1'b1;
          opt_ack_q       <= '{op: LockOpRelease, ticket: entry_ticket_q[done_idx]};
        end
      end
    end
  end

  assign lock_ack = lock_ack_q;
  assign release_ack = release_ack_q;
  assign opt_ack_valid = opt_ack_valid_q;
  assign opt_ack = opt_ack_q;

`ifndef SYNTHESIS
  initial begin
    assert (NumPorts == 2)
    else $fatal(1, "mrb_rowlock: two pipes expected");
  end

  mrb_rowlock_drained_before_ack :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> epoch_empty[!epoch_q]);
  mrb_rowlock_insert_vacant :
  assert property (@(posedge clk) disable iff (!rst_n) insert_fire |-> !entry_valid_q[insert_idx]);
  mrb_rowlock_decide_vacant :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_valid_q && !decide_host_q |-> vacant_found);
  mrb_rowlock_share_covers :
  assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(
      entry_valid_q & entry_host_q & ~entry_ghost_q
  )) <= 32'(host_held) && 32'($countones(
      entry_valid_q & ~entry_host_q
  )) <= 32'(opt_held));
  mrb_rowlock_entries_covered :
  assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(
      entry_valid_q
  )) <= 32'(entries_held));
  mrb_rowlock_full_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_cmd_full |-> lock_cmd_valid && lock_cmd.op == LockOpLock && !host_room);
  mrb_rowlock_release_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      opt_accept && opt_lock.op == LockOpRelease |->
      entry_valid_q[ticket_entry_q[opt_lock.ticket]] &&
      entry_acked_q[ticket_entry_q[opt_lock.ticket]] &&
      !entry_host_q[ticket_entry_q[opt_lock.ticket]] &&
      entry_ticket_q[ticket_entry_q[opt_lock.ticket]] == opt_lock.ticket);
  mrb_rowlock_ghost_not_blocking :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_ghost_q & entry_blocking_q) == '0);
  mrb_rowlock_free_order :
  assert property (@(posedge clk) disable iff (!rst_n) (free_mask & entry_pred_valid_q) == '0);
  mrb_rowlock_flip_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!drain_active_q || flip) |-> epoch_empty[!epoch_q]);
  mrb_rowlock_probe_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_state_q == HostProbe |-> lock_cmd_valid && lock_cmd.op == LockOpLock &&
      key_of(
      lock_cmd.table_id, lock_cmd.row
  ) == host_key_q);
`endif

endmodule

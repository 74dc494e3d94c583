module mrb_rowlock
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic lock_cmd_valid,
    input lock_cmd_t lock_cmd,
    output logic lock_cmd_ready,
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
  localparam int unsigned HoldIdxWidth = $clog2(NumHold);
  localparam int unsigned ClaimWidth = $clog2(NumHold + 1);
  localparam int unsigned ParkCountWidth = $clog2(NumHold + 1);
  localparam int unsigned InflightWidth = 16;
  localparam int unsigned OrderDepth = NumTickets + 1;
  localparam int unsigned SkidDepth = 2;
  localparam int unsigned HostLocks = 32;
  localparam int unsigned OptLocks = NumLocks - HostLocks;
  localparam int unsigned ShareWidth = $clog2(NumLocks + 1);

  typedef logic [LockIdxWidth-1:0] lock_idx_t;
  typedef logic [HoldIdxWidth-1:0] hold_idx_t;
  typedef logic [ClaimWidth-1:0] claim_t;
  typedef logic [ParkCountWidth-1:0] park_count_t;
  typedef logic [InflightWidth-1:0] inflight_t;
  typedef logic [NumLocks-1:0] lock_mask_t;
  typedef logic [$clog2(OrderDepth+1)-1:0] void_count_t;
  typedef logic [NumHold-1:0] hold_mask_t;
  typedef logic [ShareWidth-1:0] share_t;

  typedef struct packed {
    table_t table_id;
    row_t   row;
  } lock_key_t;

  // one waiting lock in request order, host or optimizer ticket
  typedef struct packed {
    logic        host;
    opt_ticket_t ticket;
  } order_t;

  typedef enum logic [1:0] {
    HostIdle,
    HostLock,
    HostRelease
  } host_state_e;

  typedef enum logic [2:0] {
    EngineIdle,
    EngineRead,
    EngineLookup,
    EngineDecide
  } engine_state_e;

  typedef enum logic [1:0] {
    ReleaseIdle,
    ReleaseInval,
    ReleaseWait,
    ReleaseDone
  } release_state_e;

  function automatic lock_key_t key_of(input table_t table_id, input row_t row);
    return '{table_id: table_id, row: row};
  endfunction

  function automatic lock_idx_t first_lock(input lock_mask_t mask);
    lock_idx_t index;
    index = '0;
    for (int i = NumLocks - 1; i >= 0; i--) begin
      if (mask[i]) index = lock_idx_t'(i);
    end
    return index;
  endfunction

  function automatic hold_idx_t first_hold(input hold_mask_t mask);
    hold_idx_t index;
    index = '0;
    for (int h = NumHold - 1; h >= 0; h--) begin
      if (mask[h]) index = hold_idx_t'(h);
    end
    return index;
  endfunction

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
  lock_key_t entry_key_q[NumLocks];
  opt_ticket_t entry_ticket_q[NumLocks];
  lock_idx_t entry_pred_q[NumLocks];
  park_count_t entry_parked_q[NumLocks];
  lock_idx_t ticket_entry_q[NumTickets];

  lock_mask_t free_mask;
  lock_mask_t promote_mask;
  lock_mask_t unblock_mask;
  lock_mask_t insert_mask;
  lock_mask_t join_mask;
  logic insert_fire;
  lock_idx_t insert_idx;
  lock_key_t insert_key;
  logic vacant_found;
  lock_idx_t vacant_idx;

  // request path, per pipe
  logic [NumPorts-1:0] a_valid_q;
  row_req_t [NumPorts-1:0] a_req_q;
  logic [NumPorts-1:0] a_reentered_q;
  lock_idx_t [NumPorts-1:0] a_from_q;
  lock_mask_t [NumPorts-1:0] a_match;
  logic [NumPorts-1:0] b_valid_q;
  row_req_t [NumPorts-1:0] b_req_q;
  logic [NumPorts-1:0] b_reentered_q;
  lock_idx_t [NumPorts-1:0] b_from_q;
  lock_mask_t [NumPorts-1:0] b_match_q;
  lock_mask_t [NumPorts-1:0] b_match_d;
  lock_mask_t [NumPorts-1:0] b_current;
  lock_mask_t [NumPorts-1:0] b_locks;
  logic [NumPorts-1:0] b_locked;
  logic [NumPorts-1:0] b_pass;
  logic [NumPorts-1:0] b_park;
  logic [NumPorts-1:0] b_take;
  logic [NumPorts-1:0] b_leave_reentered;
  logic [NumPorts-1:0] a_move;
  logic [NumPorts-1:0] a_take;
  logic [NumPorts-1:0] c_take;
  logic [NumPorts-1:0] accept;
  logic [NumPorts-1:0] claim_room;
  claim_t claims_q;

  // output skid, so checked_ready reaches no input ready
  row_req_t skid_q[NumPorts][SkidDepth];
  logic [NumPorts-1:0] skid_head_q;
  logic [NumPorts-1:0][1:0] skid_count_q;
  logic [NumPorts-1:0] skid_pop;

  // hold queue
  hold_mask_t hold_valid_q;
  hold_mask_t hold_ready_q;
  hold_mask_t hold_pipe_q;
  lock_idx_t hold_lock_q[NumHold];
  hold_idx_t hold_free_idx;
  logic hold_free_found;
  logic park_turn_q;
  logic [NumPorts-1:0] park_grant;
  logic park_any;
  logic park_pipe;
  lock_idx_t park_lock;
  row_req_t park_req;
  hold_idx_t [NumPorts-1:0] reenter_next_q;
  logic [NumPorts-1:0] reenter_found;
  hold_idx_t [NumPorts-1:0] reenter_idx;
  logic reenter_turn_q;
  logic reenter_fire;
  logic reenter_pipe;
  logic [NumPorts-1:0] read_pending_q;
  lock_idx_t [NumPorts-1:0] read_from_q;
  logic [NumPorts-1:0] reentry_valid_q;
  row_req_t [NumPorts-1:0] reentry_req_q;
  lock_idx_t [NumPorts-1:0] reentry_from_q;
  logic [NumPorts-1:0] reentry_load;
  row_req_t hold_rdata;
  logic [NumPorts-1:0] park_valid_q;
  slot_t [NumPorts-1:0] park_slot_q;
  logic [NumPorts-1:0] unpark_valid_q;
  slot_t [NumPorts-1:0] unpark_slot_q;

  // epochs
  logic epoch_q;
  inflight_t [1:0] inflight_q;
  logic drain_active_q;
  lock_mask_t group_now_q;
  lock_mask_t group_next_q;
  logic drain_done;
  logic flip;

  // command intake
  host_state_e host_state_q;
  lock_key_t host_key_q;
  logic host_looked_q;
  logic host_turn_q;
  logic host_lock_offer;
  logic opt_lock_offer;
  share_t host_used_q;
  share_t opt_used_q;
  share_t host_freed_q;
  share_t opt_freed_q;
  logic host_room;
  logic opt_room;
  logic opt_intake_ready;
  logic opt_intake_valid;
  opt_ticket_t opt_intake_ticket;
  logic opt_place;
  logic host_accept;
  logic opt_accept;
  logic order_push;
  order_t order_push_data;
  logic order_push_ready;
  logic order_pop_valid;
  order_t order_head;
  logic order_pop;

  // lock engine
  engine_state_e engine_state_q;
  logic engine_host_q;
  logic host_lookup;
  logic skip_void;
  void_count_t void_count_q;
  order_t engine_order_q;
  lock_key_t engine_key_q;
  lock_key_t key_rdata;
  logic key_read;
  lock_mask_t lookup_tail;
  lock_mask_t lookup_own;
  logic tail_hit_q;
  lock_idx_t tail_idx_q;
  logic own_hit_q;
  lock_idx_t own_idx_q;
  logic decide_pred;

  // release and acknowledges
  release_state_e release_state_q;
  lock_idx_t release_idx_q;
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
  assign host_room = host_used_q < share_t'(HostLocks);
  assign opt_room = opt_used_q < share_t'(OptLocks);
  assign host_lock_offer = lock_cmd_valid && host_state_q == HostIdle &&
      lock_cmd.op == LockOpLock && host_room;
  assign opt_lock_offer = opt_intake_valid && opt_room;
  assign lock_cmd_ready = active_q && host_state_q == HostIdle &&
      (lock_cmd.op != LockOpLock ||
       (host_room && order_push_ready && !(opt_lock_offer && !host_turn_q)));
  assign opt_lock_ready = active_q && (opt_lock.op != LockOpLock || opt_intake_ready);
  assign host_accept = lock_cmd_valid && lock_cmd_ready;
  assign opt_accept = opt_lock_valid && opt_lock_ready;
  assign opt_place = opt_lock_offer && order_push_ready && !(host_lock_offer && host_turn_q);
  assign order_push = (host_accept && lock_cmd.op == LockOpLock) || opt_place;
  assign order_push_data = '{
          host: host_accept && lock_cmd.op == LockOpLock,
          ticket: opt_intake_ticket
      };

  // optimizer locks leave the channel at once and wait here for a share
  // entry, because a lock stalled on the channel would hold back the releases
  // that free the share
  mrb_fifo #(
      .T    (opt_ticket_t),
      .Depth(NumTickets)
  ) u_opt_intake (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (opt_lock.ticket),
      .push_valid(opt_accept && opt_lock.op == LockOpLock),
      .push_ready(opt_intake_ready),
      .pop_data  (opt_intake_ticket),
      .pop_valid (opt_intake_valid),
      .pop_ready (opt_place),
      .count     ()
  );

  // each client owns a share of the entries, counted from placement until its
  // entry or ghost is freed, so a placed lock always finds a vacant entry;
  // frees are subtracted a cycle late, which only delays the next placement
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_used_q  <= '0;
      opt_used_q   <= '0;
      host_freed_q <= '0;
      opt_freed_q  <= '0;
    end else begin
      host_freed_q <= share_t'($countones(free_mask & entry_host_q));
      opt_freed_q  <= share_t'($countones(free_mask & ~entry_host_q));
      host_used_q  <= host_used_q + share_t'(host_accept && lock_cmd.op == LockOpLock) -
          share_t'(skip_void) - host_freed_q;
      opt_used_q   <= opt_used_q + share_t'(opt_place) - opt_freed_q;
    end
  end

  mrb_fifo #(
      .T    (order_t),
      .Depth(OrderDepth)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (order_push_data),
      .push_valid(order_push),
      .push_ready(order_push_ready),
      .pop_data  (order_head),
      .pop_valid (order_pop_valid),
      .pop_ready (order_pop),
      .count     ()
  );

  mrb_ram_1r1w #(
      .Width($bits(lock_key_t)),
      .Depth(NumTickets)
  ) u_ticket_key (
      .clk         (clk),
      .read_enable (key_read),
      .read_addr   (order_head.ticket),
      .rdata       (key_rdata),
      .write_enable(opt_accept && opt_lock.op == LockOpLock),
      .write_addr  (opt_lock.ticket),
      .wdata       (key_of(opt_lock.table_id, opt_lock.row))
  );

  always_comb begin
    vacant_idx   = '0;
    vacant_found = 1'b0;
    for (int i = NumLocks - 1; i >= 0; i--) begin
      if (!entry_valid_q[i]) begin
        vacant_idx   = lock_idx_t'(i);
        vacant_found = 1'b1;
      end
    end
  end

  // lookup of the engine's key: the newest entry of the key and a host lock of it
  always_comb begin
    for (int i = 0; i < NumLocks; i++) begin
      logic hit;
      hit = entry_valid_q[i] && entry_key_q[i] == engine_key_q;
      lookup_tail[i] = hit && entry_tail_q[i];
      lookup_own[i] = hit && entry_host_q[i] && !entry_ghost_q[i] && !entry_release_q[i];
    end
  end

  // a host command is looked up ahead of the locks in order, so a lock of a row
  // the host holds is acknowledged at once and its place in order is skipped
  assign host_lookup = host_state_q != HostIdle && !host_looked_q;
  assign skip_void = engine_state_q == EngineIdle && !host_lookup && order_pop_valid &&
      order_head.host && void_count_q != '0;
  assign key_read = engine_state_q == EngineIdle && !host_lookup && order_pop_valid &&
      !order_head.host;

  // the tail seen at lookup is still the tail unless it was freed since, and
  // then no entry of the key is left because entries of one key free in order
  assign decide_pred = tail_hit_q && entry_valid_q[tail_idx_q] && !free_mask[tail_idx_q];
  assign insert_fire = engine_state_q == EngineDecide && !engine_host_q && vacant_found;
  assign insert_idx = vacant_idx;
  assign insert_key = engine_key_q;
  assign order_pop = insert_fire || skip_void;

  // table changes this cycle
  always_comb begin
    for (int i = 0; i < NumLocks; i++) begin
      free_mask[i] = entry_valid_q[i] && entry_ghost_q[i] && entry_parked_q[i] == '0;
    end
  end

  always_comb begin
    insert_mask  = '0;
    unblock_mask = '0;
    if (insert_fire) insert_mask[insert_idx] = 1'b1;
    if (release_state_q == ReleaseDone) unblock_mask[release_idx_q] = 1'b1;
    for (int i = 0; i < NumLocks; i++) begin
      promote_mask[i] = entry_valid_q[i] && entry_pred_valid_q[i] &&
          free_mask[entry_pred_q[i]];
    end
    join_mask = promote_mask | (insert_fire && !decide_pred ? insert_mask : '0);
  end

  // check stage: compare in A, decide in B
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < NumLocks; i++) begin
        a_match[p][i] = entry_valid_q[i] &&
            entry_key_q[i] == key_of(a_req_q[p].table_id, a_req_q[p].row);
      end
    end
  end

  // B keeps its match vector current with every insert and free it sees, and
  // a row is locked only by its blocking entry
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      b_current[p] = b_match_q[p] & ~free_mask;
      b_locks[p] = b_current[p] & entry_blocking_q & ~unblock_mask;
      b_locked[p] = b_locks[p] != '0 && !b_req_q[p].direct;
      c_take[p] = skid_count_q[p] != 2'(SkidDepth);
      b_pass[p] = b_valid_q[p] && !b_locked[p] && c_take[p];
      b_park[p] = b_valid_q[p] && b_locked[p] && park_grant[p];
      b_take[p] = !b_valid_q[p] || b_pass[p] || b_park[p];
      b_leave_reentered[p] = b_reentered_q[p] && (b_pass[p] || b_park[p]);
      a_move[p] = a_valid_q[p] && b_take[p];
      a_take[p] = !a_valid_q[p] || a_move[p];
      reentry_load[p] = a_take[p] && reentry_valid_q[p];
      claim_room[p] = claims_q + claim_t'(p) < claim_t'(NumHold);
      req_ready[p] = active_q && a_take[p] && !reentry_valid_q[p] && claim_room[p];
      accept[p] = req_valid[p] && req_ready[p];
      if (a_move[p]) begin
        b_match_d[p] = (a_match[p] & ~free_mask) |
            (insert_mask & {NumLocks{insert_key == key_of(a_req_q[p].table_id, a_req_q[p].row)}});
      end else begin
        b_match_d[p] = b_current[p] |
            (insert_mask & {NumLocks{insert_key == key_of(b_req_q[p].table_id, b_req_q[p].row)}});
      end
    end
  end

  // one park per cycle, alternating between pipes when both need it
  always_comb begin
    park_grant = '0;
    if (b_valid_q[0] && b_locked[0] && (!park_turn_q || !(b_valid_q[1] && b_locked[1]))) begin
      park_grant[0] = 1'b1;
    end else if (b_valid_q[1] && b_locked[1]) begin
      park_grant[1] = 1'b1;
    end
  end

  assign park_any  = park_grant != '0;
  assign park_pipe = park_grant[1];
  assign park_req  = b_req_q[park_pipe];
  assign park_lock = first_lock(b_locks[park_pipe]);

  always_comb begin
    hold_free_idx   = first_hold(~hold_valid_q);
    hold_free_found = hold_valid_q != '1;
  end

  // re-entry, one hold entry read per cycle, round robin over the hold queue
  // so that every ready entry re-enters within one pass
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      hold_mask_t candidates;
      hold_mask_t later;
      for (int h = 0; h < NumHold; h++) begin
        candidates[h] = hold_valid_q[h] && hold_ready_q[h] && hold_pipe_q[h] == 1'(p);
        later[h] = candidates[h] && hold_idx_t'(h) >= reenter_next_q[p];
      end
      reenter_idx[p] = later != '0 ? first_hold(later) : first_hold(candidates);
      reenter_found[p] = candidates != '0 && !read_pending_q[p] && !reentry_valid_q[p];
    end
    reenter_fire = reenter_found != '0;
    reenter_pipe = reenter_found[1] && (reenter_turn_q || !reenter_found[0]);
  end

  mrb_ram_1r1w #(
      .Width($bits(row_req_t)),
      .Depth(NumHold)
  ) u_hold (
      .clk         (clk),
      .read_enable (reenter_fire),
      .read_addr   (reenter_idx[reenter_pipe]),
      .rdata       (hold_rdata),
      .write_enable(park_any),
      .write_addr  (hold_free_idx),
      .wdata       (park_req)
  );

  // request path registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q        <= 1'b0;
      a_valid_q       <= '0;
      a_req_q         <= '0;
      a_reentered_q   <= '0;
      a_from_q        <= '0;
      b_valid_q       <= '0;
      b_req_q         <= '0;
      b_reentered_q   <= '0;
      b_from_q        <= '0;
      b_match_q       <= '0;
      claims_q        <= '0;
      park_turn_q     <= 1'b0;
      reenter_turn_q  <= 1'b0;
      reenter_next_q  <= '0;
      read_pending_q  <= '0;
      read_from_q     <= '0;
      reentry_valid_q <= '0;
      reentry_req_q   <= '0;
      reentry_from_q  <= '0;
      park_valid_q    <= '0;
      park_slot_q     <= '0;
      unpark_valid_q  <= '0;
      unpark_slot_q   <= '0;
    end else begin
      active_q <= 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        if (reentry_load[p]) begin
          a_valid_q[p]     <= 1'b1;
          a_req_q[p]       <= reentry_req_q[p];
          a_reentered_q[p] <= 1'b1;
          a_from_q[p]      <= reentry_from_q[p];
        end else if (accept[p]) begin
          a_valid_q[p]     <= 1'b1;
          a_req_q[p]       <= req[p];
          a_reentered_q[p] <= 1'b0;
        end else if (a_move[p]) begin
          a_valid_q[p] <= 1'b0;
        end

        if (a_move[p]) begin
          b_valid_q[p]     <= 1'b1;
          b_req_q[p]       <= a_req_q[p];
          b_reentered_q[p] <= a_reentered_q[p];
          b_from_q[p]      <= a_from_q[p];
        end else if (b_take[p]) begin
          b_valid_q[p] <= 1'b0;
        end
        b_match_q[p] <= b_match_d[p];

        if (reentry_load[p]) reentry_valid_q[p] <= 1'b0;
        if (read_pending_q[p]) begin
          reentry_valid_q[p] <= 1'b1;
          reentry_req_q[p]   <= hold_rdata;
          reentry_from_q[p]  <= read_from_q[p];
        end
        read_pending_q[p] <= reenter_fire && reenter_pipe == 1'(p);
        if (reenter_fire && reenter_pipe == 1'(p)) begin
          read_from_q[p]    <= hold_lock_q[reenter_idx[p]];
          reenter_next_q[p] <= reenter_idx[p] + 1'b1;
        end

        park_valid_q[p]   <= b_park[p];
        park_slot_q[p]    <= b_req_q[p].slot;
        unpark_valid_q[p] <= reentry_load[p];
        unpark_slot_q[p]  <= reentry_req_q[p].slot;
      end
      claims_q <= claims_q + claim_t'(accept[0]) + claim_t'(accept[1]) - claim_t'(b_pass[0]) -
          claim_t'(b_pass[1]);
      if (b_valid_q == 2'b11 && b_locked == 2'b11) park_turn_q <= !park_turn_q;
      if (reenter_found == 2'b11) reenter_turn_q <= !reenter_turn_q;
    end
  end

  // output skid
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      checked_valid[p] = skid_count_q[p] != '0;
      checked[p] = skid_q[p][skid_head_q[p]];
      skid_pop[p] = checked_valid[p] && checked_ready[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_head_q  <= '0;
      skid_count_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (skid_pop[p]) skid_head_q[p] <= !skid_head_q[p];
        skid_count_q[p] <= skid_count_q[p] + 2'(b_pass[p]) - 2'(skid_pop[p]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (b_pass[p]) begin
        row_req_t entry;
        entry = b_req_q[p];
        entry.epoch = epoch_q;
        skid_q[p][skid_head_q[p]^(skid_count_q[p] != '0)] <= entry;
      end
    end
  end

  assign park_valid = park_valid_q;
  assign park_slot = park_slot_q;
  assign unpark_valid = unpark_valid_q;
  assign unpark_slot = unpark_slot_q;
  assign hold_event = park_valid_q;

  // hold entry flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
      hold_ready_q <= '0;
      hold_pipe_q  <= '0;
      for (int h = 0; h < NumHold; h++) hold_lock_q[h] <= '0;
    end else begin
      for (int h = 0; h < NumHold; h++) begin
        if (unblock_mask != '0 && hold_valid_q[h] && hold_lock_q[h] == release_idx_q) begin
          hold_ready_q[h] <= 1'b1;
        end
      end
      if (reenter_fire) hold_valid_q[reenter_idx[reenter_pipe]] <= 1'b0;
      if (park_any) begin
        hold_valid_q[hold_free_idx] <= 1'b1;
        hold_ready_q[hold_free_idx] <= 1'b0;
        hold_pipe_q[hold_free_idx]  <= park_pipe;
        hold_lock_q[hold_free_idx]  <= park_lock;
      end
    end
  end

  // requests in flight per epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        inflight_q[e] <= inflight_q[e] +
            (epoch_q == 1'(e) ? inflight_t'(b_pass[0]) + inflight_t'(b_pass[1]) : '0) -
            inflight_t'(delivered_valid[0] && delivered_epoch[0] == 1'(e)) -
            inflight_t'(delivered_valid[1] && delivered_epoch[1] == 1'(e));
      end
    end
  end

  // drain of the older epoch; entries that start blocking meanwhile wait for the next flip
  assign drain_done = drain_active_q && inflight_q[!epoch_q] == '0;
  assign flip = (drain_done && group_next_q != '0) ||
      (join_mask != '0 && (!drain_active_q || (drain_done && group_next_q == '0)));

  // acknowledges: a release goes first, grants one per cycle
  assign grant_pending = entry_valid_q & entry_blocking_q & entry_drained_q & ~entry_acked_q;
  assign grant_any = grant_pending != '0;
  assign grant_idx = first_lock(grant_pending);
  assign release_ack_fire = release_state_q == ReleaseDone;
  assign grant_fire = grant_any && (entry_host_q[grant_idx] || !release_ack_fire ||
                                    entry_host_q[release_idx_q]);

  // release: invalidate, stop blocking, then free once the held requests have re-entered
  assign inval_valid = release_state_q == ReleaseInval;
  assign inval = '{table_id: entry_key_q[release_idx_q].table_id, row: entry_key_q[release_idx_q].row};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state_q    <= HostIdle;
      host_key_q      <= '0;
      host_looked_q   <= 1'b0;
      host_turn_q     <= 1'b0;
      engine_state_q  <= EngineIdle;
      engine_host_q   <= 1'b0;
      void_count_q    <= '0;
      engine_order_q  <= '0;
      engine_key_q    <= '0;
      tail_hit_q      <= 1'b0;
      tail_idx_q      <= '0;
      own_hit_q       <= 1'b0;
      own_idx_q       <= '0;
      release_state_q <= ReleaseIdle;
      release_idx_q   <= '0;
      lock_ack_q      <= 1'b0;
      release_ack_q   <= 1'b0;
      opt_ack_valid_q <= 1'b0;
      opt_ack_q       <= '0;
      epoch_q         <= 1'b0;
      drain_active_q  <= 1'b0;
      group_now_q     <= '0;
      group_next_q    <= '0;
      entry_valid_q   <= '0;
      entry_blocking_q <= '0;
      entry_ghost_q   <= '0;
      entry_drained_q <= '0;
      entry_acked_q   <= '0;
      entry_host_q    <= '0;
      entry_tail_q    <= '0;
      entry_pred_valid_q <= '0;
      entry_release_q <= '0;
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
      if (host_lock_offer && opt_lock_offer) host_turn_q <= !host_turn_q;
      if (host_accept) begin
        host_state_q  <= lock_cmd.op == LockOpLock ? HostLock : HostRelease;
        host_key_q    <= key_of(lock_cmd.table_id, lock_cmd.row);
        host_looked_q <= 1'b0;
      end
      if (opt_accept && opt_lock.op == LockOpRelease) begin
        entry_release_q[ticket_entry_q[opt_lock.ticket]] <= 1'b1;
      end

      // lock engine
      void_count_q <= void_count_q - void_count_t'(skip_void) +
          void_count_t'(engine_state_q == EngineDecide && engine_host_q &&
                        host_state_q == HostLock && own_hit_q);
      case (engine_state_q)
        EngineIdle: begin
          if (host_lookup) begin
            engine_state_q <= EngineLookup;
            engine_host_q  <= 1'b1;
            engine_key_q   <= host_key_q;
            host_looked_q  <= 1'b1;
          end else if (order_pop_valid && !skip_void) begin
            engine_host_q  <= 1'b0;
            engine_order_q   <= order_head;
            if (order_head.host) begin
              engine_state_q <= EngineLookup;
              engine_key_q   <= host_key_q;
            end else begin
              engine_state_q <= EngineRead;
            end
          end
        end
        EngineRead: begin
          engine_state_q <= EngineLookup;
          engine_key_q   <= key_rdata;
        end
        EngineLookup: begin
          engine_state_q <= EngineDecide;
          tail_hit_q     <= lookup_tail != '0;
          tail_idx_q     <= first_lock(lookup_tail);
          own_hit_q      <= lookup_own != '0;
          own_idx_q      <= first_lock(lookup_own);
        end
        default: begin
          engine_state_q <= EngineIdle;
          if (engine_host_q && host_state_q == HostRelease) begin
            if (own_hit_q) begin
              entry_release_q[own_idx_q] <= 1'b1;
            end else begin
              release_ack_q <= 1'b1;
              host_state_q  <= HostIdle;
            end
          end else if (engine_host_q && own_hit_q) begin
            lock_ack_q   <= 1'b1;
            host_state_q <= HostIdle;
          end
        end
      endcase

      // insert
      if (insert_fire) begin
        entry_valid_q[insert_idx]      <= 1'b1;
        entry_key_q[insert_idx]        <= insert_key;
        entry_host_q[insert_idx]       <= engine_order_q.host;
        entry_ticket_q[insert_idx]     <= engine_order_q.ticket;
        entry_ghost_q[insert_idx]      <= 1'b0;
        entry_drained_q[insert_idx]    <= 1'b0;
        entry_acked_q[insert_idx]      <= 1'b0;
        entry_release_q[insert_idx]    <= 1'b0;
        entry_tail_q[insert_idx]       <= 1'b1;
        entry_blocking_q[insert_idx]   <= !decide_pred;
        entry_pred_valid_q[insert_idx] <= decide_pred;
        entry_pred_q[insert_idx]       <= tail_idx_q;
        if (decide_pred) entry_tail_q[tail_idx_q] <= 1'b0;
        if (!engine_order_q.host) ticket_entry_q[engine_order_q.ticket] <= insert_idx;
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
            park_count_t'(park_any && park_lock == lock_idx_t'(i)) -
            park_count_t'(b_leave_reentered[0] && b_from_q[0] == lock_idx_t'(i)) -
            park_count_t'(b_leave_reentered[1] && b_from_q[1] == lock_idx_t'(i));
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

      // release sequence, one entry at a time
      case (release_state_q)
        ReleaseIdle: begin
          if (entry_release_q != '0) begin
            release_state_q <= ReleaseInval;
            release_idx_q   <= first_lock(entry_release_q);
          end
        end
        ReleaseInval: begin
          if (inval_ready) release_state_q <= inval_done ? ReleaseDone : ReleaseWait;
        end
        ReleaseWait: begin
          if (inval_done) release_state_q <= ReleaseDone;
        end
        default: begin
          release_state_q                 <= ReleaseIdle;
          entry_release_q[release_idx_q]  <= 1'b0;
          entry_blocking_q[release_idx_q] <= 1'b0;
          entry_ghost_q[release_idx_q]    <= 1'b1;
          if (entry_host_q[release_idx_q]) begin
            release_ack_q <= 1'b1;
            host_state_q  <= HostIdle;
          end else begin
            opt_ack_valid_q <= 1'b1;
            opt_ack_q       <= '{op: LockOpRelease, ticket: entry_ticket_q[release_idx_q]};
          end
        end
      endcase
    end
  end

  assign lock_ack = lock_ack_q;
  assign release_ack = release_ack_q;
  assign opt_ack_valid = opt_ack_valid_q;
  assign opt_ack = opt_ack_q;

`ifndef SYNTHESIS
  logic [$clog2(NumHold+1)-1:0] hold_count;
  lock_mask_t [NumPorts-1:0] pass_block;

  always_comb begin
    hold_count = '0;
    for (int h = 0; h < NumHold; h++) hold_count += $bits(hold_count)'(hold_valid_q[h]);
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < NumLocks; i++) begin
        pass_block[p][i] = entry_valid_q[i] && entry_blocking_q[i] && !unblock_mask[i] &&
            entry_key_q[i] == key_of(b_req_q[p].table_id, b_req_q[p].row);
      end
    end
  end

  initial begin
    assert (NumPorts == 2)
    else $fatal(1, "mrb_rowlock: two pipes expected");
  end

  mrb_rowlock_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(hold_count) <= NumHold && 32'(claims_q) <= NumHold);
  mrb_rowlock_park_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) park_any |-> hold_free_found);
  mrb_rowlock_drained_before_ack :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> inflight_q[!epoch_q] == '0);
  mrb_rowlock_one_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      inval_done |-> release_state_q == ReleaseWait || (inval_valid && inval_ready));
  mrb_rowlock_inval_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      inval_valid && !inval_ready |=> inval_valid && $stable(
      inval
  ));
  mrb_rowlock_insert_vacant :
  assert property (@(posedge clk) disable iff (!rst_n) insert_fire |-> !entry_valid_q[insert_idx]);
  mrb_rowlock_decide_vacant :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_state_q == EngineDecide && !engine_host_q |-> vacant_found);
  mrb_rowlock_share_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(host_used_q) <= HostLocks && 32'(opt_used_q) <= OptLocks);
  mrb_rowlock_share_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'($countones(entry_valid_q & entry_host_q)) <= 32'(host_used_q) &&
      32'($countones(entry_valid_q & ~entry_host_q)) <= 32'(opt_used_q));
  mrb_rowlock_release_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      opt_accept && opt_lock.op == LockOpRelease |->
      entry_valid_q[ticket_entry_q[opt_lock.ticket]] &&
      entry_acked_q[ticket_entry_q[opt_lock.ticket]] &&
      !entry_host_q[ticket_entry_q[opt_lock.ticket]] &&
      entry_ticket_q[ticket_entry_q[opt_lock.ticket]] == opt_lock.ticket);
  mrb_rowlock_release_blocking :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_state_q != ReleaseIdle |-> entry_blocking_q[release_idx_q] &&
      entry_acked_q[release_idx_q]);
  mrb_rowlock_ghost_not_blocking :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_ghost_q & entry_blocking_q) == '0);
  mrb_rowlock_free_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (free_mask & entry_pred_valid_q) == '0);
  mrb_rowlock_opt_lock_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      opt_lock_valid && !opt_lock_ready |=> opt_lock_valid && $stable(
      opt_lock
  ));
  for (genvar p = 0; p < NumPorts; p++) begin : g_pipe_check
    mrb_rowlock_one_block :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        pass_block[p]
    ));
    mrb_rowlock_pass_unlocked :
    assert property (@(posedge clk) disable iff (!rst_n)
        b_pass[p] && !b_req_q[p].direct |-> pass_block[p] == '0);
    mrb_rowlock_checked_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked_valid[p] && !checked_ready[p] |=> checked_valid[p] && $stable(
        checked[p]
    ));
    mrb_rowlock_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[p] && !req_ready[p] |=> req_valid[p] && $stable(
        req[p]
    ));
    mrb_rowlock_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        delivered_valid[p] |-> inflight_q[delivered_epoch[p]] >=
        InflightWidth'(delivered_valid[0] && delivered_epoch[0] == delivered_epoch[p]) +
        InflightWidth'(delivered_valid[1] && delivered_epoch[1] == delivered_epoch[p]));
  end

  for (genvar h = 0; h < NumHold; h++) begin : g_hold_check
    mrb_rowlock_held_until_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        hold_valid_q[h] && !hold_ready_q[h] |-> entry_blocking_q[hold_lock_q[h]]);
  end
`endif

endmodule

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
    input logic opt_cmd_valid,
    input lock_cmd_t opt_cmd,
    output logic opt_cmd_ready,
    output logic opt_lock_ack,
    output logic opt_release_ack,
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
  localparam int unsigned LockIdxWidth = $clog2(NumLocks);
  localparam int unsigned HoldIdxWidth = $clog2(NumHold);
  localparam int unsigned ClaimWidth = $clog2(NumHold + 1);
  localparam int unsigned InflightWidth = 16;
  localparam int unsigned NumClients = 2;
  localparam int unsigned HostClient = 0;
  localparam int unsigned OptClient = 1;

  typedef logic [LockIdxWidth-1:0] lock_idx_t;
  typedef logic [HoldIdxWidth-1:0] hold_idx_t;
  typedef logic [ClaimWidth-1:0] claim_t;
  typedef logic [InflightWidth-1:0] inflight_t;
  typedef logic [NumLocks-1:0] lock_mask_t;

  typedef struct packed {
    table_t table_id;
    row_t   row;
  } lock_key_t;

  typedef enum logic [2:0] {
    ClientIdle,
    ClientPending,
    ClientWaitFree,
    ClientDrain,
    ClientRelease
  } client_state_e;

  typedef enum logic {
    EngineLookup,
    EngineDecide
  } engine_state_e;

  typedef enum logic [1:0] {
    ReleaseIdle,
    ReleaseInval,
    ReleaseWait,
    ReleaseFree
  } release_state_e;

  function automatic lock_key_t key_of(input table_t table_id, input row_t row);
    return '{table_id: table_id, row: row};
  endfunction

  function automatic lock_idx_t lock_index(input lock_mask_t mask);
    lock_idx_t index;
    index = '0;
    for (int i = 0; i < NumLocks; i++) begin
      if (mask[i]) index = index | lock_idx_t'(i);
    end
    return index;
  endfunction

  logic active_q;

  // lock table
  logic [NumLocks-1:0] lock_valid_q;
  lock_key_t lock_key_q[NumLocks];
  logic insert_fire;
  lock_idx_t insert_idx;
  lock_key_t insert_key;
  logic free_fire;
  lock_idx_t free_idx;
  lock_mask_t free_mask;
  lock_mask_t insert_mask;
  lock_idx_t vacant_idx;
  logic vacant_found;

  // request path, per pipe
  logic [NumPorts-1:0] a_valid_q;
  row_req_t [NumPorts-1:0] a_req_q;
  lock_mask_t [NumPorts-1:0] a_match;
  logic [NumPorts-1:0] b_valid_q;
  row_req_t [NumPorts-1:0] b_req_q;
  lock_mask_t [NumPorts-1:0] b_match_q;
  lock_mask_t [NumPorts-1:0] b_match_d;
  lock_mask_t [NumPorts-1:0] b_locks;
  logic [NumPorts-1:0] b_locked;
  logic [NumPorts-1:0] b_pass;
  logic [NumPorts-1:0] b_park;
  logic [NumPorts-1:0] b_take;
  logic [NumPorts-1:0] a_move;
  logic [NumPorts-1:0] a_take;
  logic [NumPorts-1:0] c_valid_q;
  row_req_t [NumPorts-1:0] c_req_q;
  logic [NumPorts-1:0] c_take;
  logic [NumPorts-1:0] accept;
  logic [NumPorts-1:0] claim_room;
  claim_t claims_q;

  // hold queue
  logic [NumHold-1:0] hold_valid_q;
  logic [NumHold-1:0] hold_ready_q;
  logic [NumHold-1:0] hold_pipe_q;
  lock_idx_t hold_lock_q[NumHold];
  hold_idx_t hold_free_idx;
  logic hold_free_found;
  logic park_turn_q;
  logic [NumPorts-1:0] park_grant;
  logic park_any;
  logic park_pipe;
  row_req_t park_req;
  logic [NumPorts-1:0] reenter_found;
  hold_idx_t [NumPorts-1:0] reenter_idx;
  logic reenter_turn_q;
  logic reenter_fire;
  logic reenter_pipe;
  logic [NumPorts-1:0] read_pending_q;
  logic [NumPorts-1:0] reentry_valid_q;
  row_req_t [NumPorts-1:0] reentry_req_q;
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
  logic [NumClients-1:0] group_now_q;
  logic [NumClients-1:0] group_next_q;
  logic drain_done;
  logic flip;

  // commands
  logic [NumClients-1:0] client_valid;
  lock_cmd_t [NumClients-1:0] client_cmd;
  logic [NumClients-1:0] client_ready;
  client_state_e [NumClients-1:0] client_state_q;
  lock_cmd_t [NumClients-1:0] client_cmd_q;
  logic [NumClients-1:0] eligible;
  engine_state_e engine_state_q;
  logic engine_client_q;
  logic engine_turn_q;
  logic lookup_hit_q;
  lock_idx_t lookup_idx_q;
  lock_mask_t lookup_match;
  logic lookup_fire;
  logic lookup_client;
  logic free_seen_q;
  lock_cmd_t decide_cmd;
  logic decide_retry;
  logic [NumClients-1:0] lock_ack_d;
  logic [NumClients-1:0] lock_ack_q;
  logic [NumClients-1:0] release_ack_q;
  release_state_e release_state_q;
  lock_idx_t release_idx_q;
  logic release_client_q;

  assign client_valid = {opt_cmd_valid, lock_cmd_valid};
  assign client_cmd = {opt_cmd, lock_cmd};
  assign lock_cmd_ready = client_ready[HostClient];
  assign opt_cmd_ready = client_ready[OptClient];
  assign lock_ack = lock_ack_q[HostClient];
  assign opt_lock_ack = lock_ack_q[OptClient];
  assign release_ack = release_ack_q[HostClient];
  assign opt_release_ack = release_ack_q[OptClient];

  for (genvar c = 0; c < NumClients; c++) begin : g_client_ready
    assign client_ready[c] = active_q && client_state_q[c] == ClientIdle;
  end

  // table changes this cycle
  always_comb begin
    free_mask   = '0;
    insert_mask = '0;
    if (free_fire) free_mask[free_idx] = 1'b1;
    if (insert_fire) insert_mask[insert_idx] = 1'b1;
  end

  always_comb begin
    vacant_idx   = '0;
    vacant_found = 1'b0;
    for (int i = NumLocks - 1; i >= 0; i--) begin
      if (!lock_valid_q[i]) begin
        vacant_idx   = lock_idx_t'(i);
        vacant_found = 1'b1;
      end
    end
  end

  // check stage: compare in A, decide in B
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < NumLocks; i++) begin
        a_match[p][i] = lock_valid_q[i] &&
            lock_key_q[i] == key_of(a_req_q[p].table_id, a_req_q[p].row);
      end
    end
  end

  // B keeps its match vector current with every insert and free it sees, so
  // its decision is exact however long it waits
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      b_locks[p] = b_match_q[p] & ~free_mask;
      b_locked[p] = b_locks[p] != '0;
      c_take[p] = !c_valid_q[p] || checked_ready[p];
      b_pass[p] = b_valid_q[p] && !b_locked[p] && c_take[p];
      b_park[p] = b_valid_q[p] && b_locked[p] && park_grant[p];
      b_take[p] = !b_valid_q[p] || b_pass[p] || b_park[p];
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
        b_match_d[p] = b_locks[p] |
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
  always_comb begin
    park_req = b_req_q[park_pipe];
  end

  always_comb begin
    hold_free_idx   = '0;
    hold_free_found = 1'b0;
    for (int h = NumHold - 1; h >= 0; h--) begin
      if (!hold_valid_q[h]) begin
        hold_free_idx   = hold_idx_t'(h);
        hold_free_found = 1'b1;
      end
    end
  end

  // re-entry, one hold entry read per cycle
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      reenter_idx[p]   = '0;
      reenter_found[p] = 1'b0;
      for (int h = NumHold - 1; h >= 0; h--) begin
        if (hold_valid_q[h] && hold_ready_q[h] && hold_pipe_q[h] == 1'(p)) begin
          reenter_idx[p]   = hold_idx_t'(h);
          reenter_found[p] = 1'b1;
        end
      end
      reenter_found[p] = reenter_found[p] && !read_pending_q[p] && !reentry_valid_q[p];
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
      b_valid_q       <= '0;
      b_req_q         <= '0;
      b_match_q       <= '0;
      c_valid_q       <= '0;
      c_req_q         <= '0;
      claims_q        <= '0;
      park_turn_q     <= 1'b0;
      reenter_turn_q  <= 1'b0;
      read_pending_q  <= '0;
      reentry_valid_q <= '0;
      reentry_req_q   <= '0;
      park_valid_q    <= '0;
      park_slot_q     <= '0;
      unpark_valid_q  <= '0;
      unpark_slot_q   <= '0;
    end else begin
      active_q <= 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        if (reentry_load[p]) begin
          a_valid_q[p] <= 1'b1;
          a_req_q[p]   <= reentry_req_q[p];
        end else if (accept[p]) begin
          a_valid_q[p] <= 1'b1;
          a_req_q[p]   <= req[p];
        end else if (a_move[p]) begin
          a_valid_q[p] <= 1'b0;
        end

        if (a_move[p]) begin
          b_valid_q[p] <= 1'b1;
          b_req_q[p]   <= a_req_q[p];
        end else if (b_take[p]) begin
          b_valid_q[p] <= 1'b0;
        end
        b_match_q[p] <= b_match_d[p];

        if (b_pass[p]) begin
          c_valid_q[p]     <= 1'b1;
          c_req_q[p]       <= b_req_q[p];
          c_req_q[p].epoch <= epoch_q;
        end else if (checked_ready[p]) begin
          c_valid_q[p] <= 1'b0;
        end

        if (reentry_load[p]) reentry_valid_q[p] <= 1'b0;
        if (read_pending_q[p]) begin
          reentry_valid_q[p] <= 1'b1;
          reentry_req_q[p]   <= hold_rdata;
        end
        read_pending_q[p] <= reenter_fire && reenter_pipe == 1'(p);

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

  assign checked_valid = c_valid_q;
  assign checked = c_req_q;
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
        if (free_fire && hold_valid_q[h] && hold_lock_q[h] == free_idx) hold_ready_q[h] <= 1'b1;
      end
      if (reenter_fire) hold_valid_q[reenter_idx[reenter_pipe]] <= 1'b0;
      if (park_any) begin
        hold_valid_q[hold_free_idx] <= 1'b1;
        hold_ready_q[hold_free_idx] <= 1'b0;
        hold_pipe_q[hold_free_idx]  <= park_pipe;
        hold_lock_q[hold_free_idx]  <= lock_index(b_locks[park_pipe]);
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

  // command lookup, one command at a time
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      eligible[c] = client_state_q[c] == ClientPending;
    end
    lookup_fire   = engine_state_q == EngineLookup && eligible != '0;
    lookup_client = eligible[1] && (engine_turn_q || !eligible[0]);
    for (int i = 0; i < NumLocks; i++) begin
      lookup_match[i] = lock_valid_q[i] && lock_key_q[i] ==
          key_of(client_cmd_q[lookup_client].table_id, client_cmd_q[lookup_client].row);
    end
  end

  // A lock decided while an entry is being freed, or just after, looks up
  // again: the hit or the full table it saw may be stale.
  assign decide_cmd = client_cmd_q[engine_client_q];
  assign decide_retry = free_fire || free_seen_q;
  assign insert_fire = engine_state_q == EngineDecide && decide_cmd.op == LockOpLock &&
      !decide_retry && !lookup_hit_q && vacant_found;
  assign insert_idx = vacant_idx;
  assign insert_key = key_of(decide_cmd.table_id, decide_cmd.row);

  // drain of the older epoch; locks inserted meanwhile wait for the next flip
  assign drain_done = drain_active_q && inflight_q[!epoch_q] == '0;
  assign flip = (drain_done && group_next_q != '0) ||
      (insert_fire && (!drain_active_q || (drain_done && group_next_q == '0)));

  always_comb begin
    lock_ack_d = '0;
    if (drain_done) lock_ack_d = group_now_q;
    if (engine_state_q == EngineDecide && decide_cmd.op == LockOpLock && !decide_retry &&
        lookup_hit_q) begin
      lock_ack_d[engine_client_q] = 1'b1;
    end
  end

  // release: invalidate, then free the entry
  assign inval_valid = release_state_q == ReleaseInval;
  assign inval = '{
          table_id: lock_key_q[release_idx_q].table_id,
          row: lock_key_q[release_idx_q].row
      };
  assign free_fire = release_state_q == ReleaseFree;
  assign free_idx = release_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumClients; c++) client_state_q[c] <= ClientIdle;
      client_cmd_q     <= '0;
      engine_state_q   <= EngineLookup;
      engine_client_q  <= 1'b0;
      engine_turn_q    <= 1'b0;
      lookup_hit_q     <= 1'b0;
      lookup_idx_q     <= '0;
      free_seen_q      <= 1'b0;
      lock_ack_q       <= '0;
      release_ack_q    <= '0;
      release_state_q  <= ReleaseIdle;
      release_idx_q    <= '0;
      release_client_q <= 1'b0;
      epoch_q          <= 1'b0;
      drain_active_q   <= 1'b0;
      group_now_q      <= '0;
      group_next_q     <= '0;
      lock_valid_q     <= '0;
      for (int i = 0; i < NumLocks; i++) lock_key_q[i] <= '0;
    end else begin
      free_seen_q   <= free_fire;
      lock_ack_q    <= lock_ack_d;
      release_ack_q <= '0;

      // client ports
      for (int c = 0; c < NumClients; c++) begin
        if (client_valid[c] && client_ready[c]) begin
          client_state_q[c] <= ClientPending;
          client_cmd_q[c]   <= client_cmd[c];
        end
        if (client_state_q[c] == ClientWaitFree && free_fire) client_state_q[c] <= ClientPending;
        if (lock_ack_d[c]) client_state_q[c] <= ClientIdle;
      end

      // lookup and decision
      if (lookup_fire) begin
        engine_state_q  <= EngineDecide;
        engine_client_q <= lookup_client;
        lookup_hit_q    <= lookup_match != '0;
        lookup_idx_q    <= lock_index(lookup_match);
        if (eligible == 2'b11) engine_turn_q <= !engine_turn_q;
      end
      if (engine_state_q == EngineDecide) begin
        engine_state_q <= EngineLookup;
        if (decide_cmd.op == LockOpLock) begin
          if (decide_retry) begin
            client_state_q[engine_client_q] <= ClientPending;
          end else if (!lookup_hit_q && !vacant_found) begin
            client_state_q[engine_client_q] <= ClientWaitFree;
          end else if (!lookup_hit_q) begin
            client_state_q[engine_client_q] <= ClientDrain;
          end
        end else if (lookup_hit_q && release_state_q != ReleaseIdle) begin
          client_state_q[engine_client_q] <= ClientPending;
        end else if (lookup_hit_q) begin
          client_state_q[engine_client_q] <= ClientRelease;
          release_state_q <= ReleaseInval;
          release_idx_q <= lookup_idx_q;
          release_client_q <= engine_client_q;
        end else begin
          client_state_q[engine_client_q] <= ClientIdle;
          release_ack_q[engine_client_q]  <= 1'b1;
        end
      end

      if (insert_fire) begin
        lock_valid_q[insert_idx] <= 1'b1;
        lock_key_q[insert_idx]   <= insert_key;
      end

      // epoch groups
      if (flip) epoch_q <= !epoch_q;
      if (drain_done) begin
        group_now_q <= group_next_q;
        group_next_q <= '0;
        drain_active_q <= group_next_q != '0;
      end
      if (insert_fire) begin
        if (!drain_active_q || (drain_done && group_next_q == '0)) begin
          drain_active_q <= 1'b1;
          group_now_q    <= '0;
          group_now_q[engine_client_q] <= 1'b1;
        end else if (drain_done) begin
          group_now_q <= group_next_q;
          group_now_q[engine_client_q] <= 1'b1;
        end else begin
          group_next_q[engine_client_q] <= 1'b1;
        end
      end

      // release sequence
      case (release_state_q)
        ReleaseInval: begin
          if (inval_ready) release_state_q <= inval_done ? ReleaseFree : ReleaseWait;
        end
        ReleaseWait: begin
          if (inval_done) release_state_q <= ReleaseFree;
        end
        ReleaseFree: begin
          release_state_q <= ReleaseIdle;
          lock_valid_q[release_idx_q] <= 1'b0;
          release_ack_q[release_client_q] <= 1'b1;
          client_state_q[release_client_q] <= ClientIdle;
        end
        default: ;
      endcase
    end
  end

`ifndef SYNTHESIS
  logic [$clog2(NumHold+1)-1:0] hold_count;
  lock_mask_t [NumPorts-1:0] pass_match;
  lock_mask_t insert_match;

  always_comb begin
    hold_count = '0;
    for (int i = 0; i < NumLocks; i++)
    insert_match[i] = lock_valid_q[i] && lock_key_q[i] == insert_key;
    for (int h = 0; h < NumHold; h++) hold_count += $bits(hold_count)'(hold_valid_q[h]);
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < NumLocks; i++) begin
        pass_match[p][i] = lock_valid_q[i] &&
            lock_key_q[i] == key_of(b_req_q[p].table_id, b_req_q[p].row);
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
  mrb_rowlock_insert_unique :
  assert property (@(posedge clk) disable iff (!rst_n) insert_fire |-> insert_match == '0);
  for (genvar p = 0; p < NumPorts; p++) begin : g_pipe_check
    mrb_rowlock_one_match :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        a_match[p]
    ) && $onehot0(
        b_match_q[p]
    ));
    mrb_rowlock_pass_unlocked :
    assert property (@(posedge clk) disable iff (!rst_n)
        b_pass[p] |-> (pass_match[p] & ~free_mask) == '0);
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
        hold_valid_q[h] && !hold_ready_q[h] |-> lock_valid_q[hold_lock_q[h]]);
  end
`endif

endmodule

module mrb_rowlock_check
  import mrb_pkg::*;
  import mrb_rowlock_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    localparam int unsigned NumLocks = Cfg.row_locks,
    localparam int unsigned LockIdxWidth = $clog2(NumLocks)
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           active,
    input  logic                                           epoch,
    input  logic      [    NumPorts-1:0]                   req_valid,
    input  row_req_t  [    NumPorts-1:0]                   req,
    output logic      [    NumPorts-1:0]                   req_ready,
    output logic      [    NumPorts-1:0]                   checked_valid,
    output row_req_t  [    NumPorts-1:0]                   checked,
    input  logic      [    NumPorts-1:0]                   checked_ready,
    output logic      [    NumPorts-1:0]                   held_valid,
    output logic      [    NumPorts-1:0]                   park_valid,
    output slot_t     [    NumPorts-1:0]                   park_slot,
    output logic      [    NumPorts-1:0]                   unpark_valid,
    output slot_t     [    NumPorts-1:0]                   unpark_slot,
    input  logic      [    NumPorts-1:0]                   delivered_valid,
    input  logic      [    NumPorts-1:0]                   delivered_epoch,
    input  logic      [    NumLocks-1:0]                   entry_valid,
    input  logic      [    NumLocks-1:0]                   entry_blocking,
    input  lock_key_t [    NumLocks-1:0]                   entry_key,
    input  logic      [    NumLocks-1:0]                   free_mask,
    input  logic      [    NumLocks-1:0]                   insert_mask,
    input  lock_key_t                                      insert_key,
    input  logic                                           unblock_valid,
    input  logic      [LockIdxWidth-1:0]                   unblock_idx,
    output logic      [    NumPorts-1:0]                   park_fire,
    output logic      [    NumPorts-1:0][LockIdxWidth-1:0] park_lock,
    output logic      [    NumPorts-1:0]                   leave_valid,
    output logic      [    NumPorts-1:0][LockIdxWidth-1:0] leave_lock,
    output logic      [             1:0]                   epoch_empty
);

  localparam int unsigned NumHold = Cfg.hold_entries;
  localparam int unsigned HoldPerPipe = NumHold / NumPorts;
  localparam int unsigned ClaimWidth = $clog2(HoldPerPipe + 1);
  localparam int unsigned InflightWidth = 16;
  localparam int unsigned SkidDepth = 2;
  localparam int unsigned NumSlots = Cfg.slots_per_pipe;
  localparam int unsigned SlotIdxWidth = $clog2(NumSlots);

  // A slot whose first read parks can have this many more reads on their way to
  // stage B: the eight output credits of mrb_fetch, its issue register, stage A
  // and the pick made in the cycle of the park pulse.
  localparam int unsigned SlotReadsAfterPark = 11;
  localparam int unsigned SlotHeldMax = 1 + SlotReadsAfterPark;
  localparam int unsigned SlotHeldWidth = $clog2(SlotHeldMax + 1);
  localparam int unsigned HoldNeeded = NumSlots * SlotHeldMax + 2;

  typedef logic [LockIdxWidth-1:0] lock_idx_t;
  typedef logic [ClaimWidth-1:0] claim_t;
  typedef logic [InflightWidth-1:0] inflight_t;
  typedef logic [NumLocks-1:0] lock_mask_t;
  typedef logic [SlotIdxWidth-1:0] slot_idx_t;
  typedef logic [SlotHeldWidth-1:0] slot_held_t;

  lock_mask_t unblock_mask;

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
  claim_t [NumPorts-1:0] claims_q;

  // output skid, so checked_ready reaches no input ready
  row_req_t skid_q[NumPorts][SkidDepth];
  logic [NumPorts-1:0] skid_head_q;
  logic [NumPorts-1:0][1:0] skid_count_q;
  logic [NumPorts-1:0] skid_pop;

  // hold lists and re-entry
  logic [NumPorts-1:0] reentry_valid;
  row_req_t [NumPorts-1:0] reentry_req;
  lock_idx_t [NumPorts-1:0] reentry_from;
  logic [NumPorts-1:0] reentry_load;
  logic [NumPorts-1:0] hold_room;
  lock_idx_t [NumPorts-1:0] block_idx;
  logic [NumPorts-1:0] held_valid_q;
  logic [NumPorts-1:0] park_valid_q;
  slot_t [NumPorts-1:0] park_slot_q;
  logic [NumPorts-1:0] unpark_valid_q;
  slot_t [NumPorts-1:0] unpark_slot_q;

  // held reads per slot; park and unpark mark the first and the last
  slot_held_t slot_held_q[NumPorts][NumSlots];
  slot_idx_t [NumPorts-1:0] park_slot_idx;
  slot_idx_t [NumPorts-1:0] leave_slot_idx;
  logic [NumPorts-1:0] slot_park_first;
  logic [NumPorts-1:0] slot_leave_last;

  // requests in flight per epoch
  inflight_t [1:0] inflight_q;

  always_comb begin
    unblock_mask = '0;
    if (unblock_valid) unblock_mask[unblock_idx] = 1'b1;
  end

  // check stage: compare in A, decide in B
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < NumLocks; i++) begin
        a_match[p][i] = entry_valid[i] &&
            entry_key[i] == key_of(a_req_q[p].table_id, a_req_q[p].row);
      end
    end
  end

  // B keeps its match vector current with every insert and free it sees, and
  // a row is locked only by its blocking entry
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      b_current[p] = b_match_q[p] & ~free_mask;
      b_locks[p] = b_current[p] & entry_blocking & ~unblock_mask;
      b_locked[p] = b_locks[p] != '0 && !b_req_q[p].direct;
      c_take[p] = skid_count_q[p] != 2'(SkidDepth);
      b_pass[p] = b_valid_q[p] && !b_locked[p] && c_take[p];
      b_park[p] = b_valid_q[p] && b_locked[p];
      b_take[p] = !b_valid_q[p] || b_pass[p] || b_park[p];
      b_leave_reentered[p] = b_reentered_q[p] && (b_pass[p] || b_park[p]);
      a_move[p] = a_valid_q[p] && b_take[p];
      a_take[p] = !a_valid_q[p] || a_move[p];
      reentry_load[p] = a_take[p] && reentry_valid[p];
      claim_room[p] = claims_q[p] < claim_t'(HoldPerPipe);
      req_ready[p] = active && a_take[p] && !reentry_valid[p] && claim_room[p];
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

  // held reads wait on a list of their lock, one pool per pipe; a read claims
  // its entry when it is taken, so a park always finds one
  for (genvar p = 0; p < NumPorts; p++) begin : g_hold
    mrb_prio_enc #(
        .Width(NumLocks)
    ) u_block (
        .request    (b_locks[p]),
        .grant      (),
        .grant_index(block_idx[p]),
        .grant_valid(),
        .above      ()
    );

    mrb_rowlock_hold #(
        .NumLocks(NumLocks),
        .Depth   (HoldPerPipe)
    ) u_hold (
        .clk          (clk),
        .rst_n        (rst_n),
        .park_valid   (b_park[p]),
        .park_req     (b_req_q[p]),
        .park_lock    (block_idx[p]),
        .park_room    (hold_room[p]),
        .release_valid(unblock_valid),
        .release_lock (unblock_idx),
        .lock_blocking(entry_blocking),
        .reenter_valid(reentry_valid[p]),
        .reenter_req  (reentry_req[p]),
        .reenter_lock (reentry_from[p]),
        .reenter_ready(reentry_load[p])
    );
  end

  assign park_fire = b_park;
  assign park_lock = block_idx;

  // request path registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q      <= '0;
      a_req_q        <= '0;
      a_reentered_q  <= '0;
      a_from_q       <= '0;
      b_valid_q      <= '0;
      b_req_q        <= '0;
      b_reentered_q  <= '0;
      b_from_q       <= '0;
      b_match_q      <= '0;
      claims_q       <= '0;
      held_valid_q   <= '0;
      park_valid_q   <= '0;
      park_slot_q    <= '0;
      unpark_valid_q <= '0;
      unpark_slot_q  <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (reentry_load[p]) begin
          a_valid_q[p]     <= 1'b1;
          a_req_q[p]       <= reentry_req[p];
          a_reentered_q[p] <= 1'b1;
          a_from_q[p]      <= reentry_from[p];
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
        b_match_q[p]      <= b_match_d[p];

        held_valid_q[p]   <= b_park[p];
        park_valid_q[p]   <= slot_park_first[p];
        park_slot_q[p]    <= b_req_q[p].slot;
        unpark_valid_q[p] <= slot_leave_last[p];
        unpark_slot_q[p]  <= reentry_req[p].slot;
        claims_q[p]       <= claims_q[p] + claim_t'(accept[p]) - claim_t'(b_pass[p]);
      end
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
        entry.epoch = epoch;
        skid_q[p][skid_head_q[p]^(skid_count_q[p]!='0)] <= entry;
      end
    end
  end

  assign held_valid = held_valid_q;
  assign park_valid = park_valid_q;
  assign park_slot = park_slot_q;
  assign unpark_valid = unpark_valid_q;
  assign unpark_slot = unpark_slot_q;
  assign leave_valid = b_leave_reentered;
  assign leave_lock = b_from_q;
  assign epoch_empty = {inflight_q[1] == '0, inflight_q[0] == '0};

  // A slot stays parked until its last held read re-enters, because mrb_fetch
  // keeps one flag per slot. A read parked and one re-entered on the same slot
  // in one cycle leave the count and the flag as they are.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      park_slot_idx[p] = b_req_q[p].slot[SlotIdxWidth-1:0];
      leave_slot_idx[p] = reentry_req[p].slot[SlotIdxWidth-1:0];
      slot_park_first[p] = b_park[p] && slot_held_q[p][park_slot_idx[p]] == '0;
      slot_leave_last[p] = reentry_load[p] && slot_held_q[p][leave_slot_idx[p]] == slot_held_t'(1) &&
          !(b_park[p] && park_slot_idx[p] == leave_slot_idx[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int s = 0; s < NumSlots; s++) slot_held_q[p][s] <= '0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int s = 0; s < NumSlots; s++) begin
          slot_held_q[p][s] <= slot_held_q[p][s] +
              slot_held_t'(b_park[p] && park_slot_idx[p] == slot_idx_t'(s)) -
              slot_held_t'(reentry_load[p] && leave_slot_idx[p] == slot_idx_t'(s));
        end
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
            (epoch == 1'(e) ? inflight_t'(b_pass[0]) + inflight_t'(b_pass[1]) : '0) -
            inflight_t'(delivered_valid[0] && delivered_epoch[0] == 1'(e)) -
            inflight_t'(delivered_valid[1] && delivered_epoch[1] == 1'(e));
      end
    end
  end

`ifndef SYNTHESIS
  lock_mask_t [NumPorts-1:0] pass_block;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < NumLocks; i++) begin
        pass_block[p][i] = entry_valid[i] && entry_blocking[i] && !unblock_mask[i] &&
            entry_key[i] == key_of(b_req_q[p].table_id, b_req_q[p].row);
      end
    end
  end

  initial begin
    assert (NumPorts == 2)
    else $fatal(1, "mrb_rowlock_check: two pipes expected");
    assert (HoldPerPipe >= HoldNeeded)
    else
      $fatal(
          1, "mrb_rowlock_check: %0d hold entries per pipe, %0d needed", HoldPerPipe, HoldNeeded
      );
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_pipe_check
    mrb_rowlock_claim_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(claims_q[p]) <= HoldPerPipe);
    mrb_rowlock_park_has_room :
    assert property (@(posedge clk) disable iff (!rst_n) b_park[p] |-> hold_room[p]);
    mrb_rowlock_one_block :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pass_block[p]));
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
    mrb_rowlock_slot_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        b_park[p] |-> 32'(slot_held_q[p][park_slot_idx[p]]) < SlotHeldMax ||
        reentry_load[p] && leave_slot_idx[p] == park_slot_idx[p]);
    mrb_rowlock_slot_leave :
    assert property (@(posedge clk) disable iff (!rst_n)
        reentry_load[p] |-> slot_held_q[p][leave_slot_idx[p]] != '0);
    mrb_rowlock_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        delivered_valid[p] |-> inflight_q[delivered_epoch[p]] >=
        InflightWidth'(delivered_valid[0] && delivered_epoch[0] == delivered_epoch[p]) +
        InflightWidth'(delivered_valid[1] && delivered_epoch[1] == delivered_epoch[p]));
  end

`endif

endmodule

module mrb_rowlock_hold
  import mrb_pkg::*;
#(
    parameter int unsigned NumLocks = 128,
    parameter int unsigned Depth = 258,
    localparam int unsigned LockIdxWidth = $clog2(NumLocks)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        park_valid,
    input  row_req_t                    park_req,
    input  logic     [LockIdxWidth-1:0] park_lock,
    output logic                        park_room,
    input  logic                        release_valid,
    input  logic     [LockIdxWidth-1:0] release_lock,
    input  logic     [    NumLocks-1:0] lock_blocking,
    output logic                        reenter_valid,
    output row_req_t                    reenter_req,
    output logic     [LockIdxWidth-1:0] reenter_lock,
    input  logic                        reenter_ready
);

  localparam int unsigned HoldIdxWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned ReentryDepth = 4;
  localparam int unsigned FreeFlopBits = 4096;

  typedef logic [LockIdxWidth-1:0] lock_idx_t;
  typedef logic [HoldIdxWidth-1:0] hold_idx_t;
  typedef logic [CountWidth-1:0] hold_count_t;

  typedef struct packed {
    row_req_t  req;
    lock_idx_t lock;
  } reentry_t;

  // held reads: one list per lock, and one list of released reads in release order
  hold_idx_t next_q[Depth];
  lock_idx_t owner_q[Depth];
  logic [NumLocks-1:0] list_valid_q;
  hold_idx_t list_head_q[NumLocks];
  hold_idx_t list_tail_q[NumLocks];
  logic ready_valid_q;
  hold_idx_t ready_head_q;
  hold_idx_t ready_tail_q;

  // free entries: never used ones from a counter, then returned ones in order
  hold_count_t fresh_q;
  logic fresh_left;
  hold_idx_t recycled_idx;
  logic recycled_valid;
  hold_idx_t alloc_idx;

  // walk of the released list, one read per cycle
  logic walk;
  logic walk_last;
  logic splice;
  logic splice_append;
  logic read_pending_q;
  lock_idx_t read_lock_q;
  row_req_t hold_rdata;
  logic [$clog2(ReentryDepth+1)-1:0] reentry_count;
  reentry_t reentry_head;

  assign fresh_left = fresh_q != hold_count_t'(Depth);
  assign alloc_idx  = fresh_left ? hold_idx_t'(fresh_q) : recycled_idx;
  assign park_room  = fresh_left || recycled_valid;

  // Returned entries go to RAM past the flop limit of the RAM wrappers. There an entry shows at
  // the pop three cycles after its walk, while its read still holds a claim on its way back to
  // stage B, so a park still finds an entry.
  if (Depth * HoldIdxWidth > FreeFlopBits) begin : g_free_ram
    mrb_pool_in_fifo #(
        .T             (hold_idx_t),
        .Depth         (Depth),
        .PushNeverWaits(1'b1)
    ) u_free (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_data (ready_head_q),
        .push_valid(walk),
        .push_ready(),
        .pop_data  (recycled_idx),
        .pop_valid (recycled_valid),
        .pop_ready (park_valid && !fresh_left),
        .count     ()
    );
  end else begin : g_free_flops
    mrb_fifo #(
        .T             (hold_idx_t),
        .Depth         (Depth),
        .PushNeverWaits(1'b1)
    ) u_free (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_data (ready_head_q),
        .push_valid(walk),
        .push_ready(),
        .pop_data  (recycled_idx),
        .pop_valid (recycled_valid),
        .pop_ready (park_valid && !fresh_left),
        .count     ()
    );
  end

  mrb_ram_1r1w #(
      .Width($bits(row_req_t)),
      .Depth(Depth)
  ) u_data (
      .clk         (clk),
      .read_enable (walk),
      .read_addr   (ready_head_q),
      .rdata       (hold_rdata),
      .write_enable(park_valid),
      .write_addr  (alloc_idx),
      .wdata       (park_req)
  );

  // a read is started only when the re-entry buffer has room for it
  assign walk = ready_valid_q && 32'(reentry_count) + 32'(read_pending_q) < ReentryDepth;
  assign walk_last = ready_head_q == ready_tail_q;
  assign splice = release_valid && list_valid_q[release_lock];
  assign splice_append = ready_valid_q && !(walk && walk_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q        <= '0;
      list_valid_q   <= '0;
      ready_valid_q  <= 1'b0;
      ready_head_q   <= '0;
      ready_tail_q   <= '0;
      read_pending_q <= 1'b0;
      read_lock_q    <= '0;
      for (int l = 0; l < NumLocks; l++) begin
        list_head_q[l] <= '0;
        list_tail_q[l] <= '0;
      end
      for (int h = 0; h < Depth; h++) begin
        next_q[h]  <= '0;
        owner_q[h] <= '0;
      end
    end else begin
      // park at the tail of the lock's list
      if (park_valid) begin
        if (fresh_left) fresh_q <= fresh_q + 1'b1;
        owner_q[alloc_idx] <= park_lock;
        list_tail_q[park_lock] <= alloc_idx;
        if (list_valid_q[park_lock]) begin
          next_q[list_tail_q[park_lock]] <= alloc_idx;
        end else begin
          list_head_q[park_lock]  <= alloc_idx;
          list_valid_q[park_lock] <= 1'b1;
        end
      end

      // walk
      read_pending_q <= walk;
      if (walk) begin
        read_lock_q <= owner_q[ready_head_q];
        if (walk_last) ready_valid_q <= 1'b0;
        else ready_head_q <= next_q[ready_head_q];
      end

      // a release moves its whole list behind the released reads
      if (splice) begin
        list_valid_q[release_lock] <= 1'b0;
        ready_tail_q <= list_tail_q[release_lock];
        if (splice_append) begin
          next_q[ready_tail_q] <= list_head_q[release_lock];
        end else begin
          ready_head_q  <= list_head_q[release_lock];
          ready_valid_q <= 1'b1;
        end
      end
    end
  end

  mrb_fifo #(
      .T             (reentry_t),
      .Depth         (ReentryDepth),
      .PushNeverWaits(1'b1)
  ) u_reentry (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data ('{req: hold_rdata, lock: read_lock_q}),
      .push_valid(read_pending_q),
      .push_ready(),
      .pop_data  (reentry_head),
      .pop_valid (reenter_valid),
      .pop_ready (reenter_ready),
      .count     (reentry_count)
  );

  assign reenter_req  = reentry_head.req;
  assign reenter_lock = reentry_head.lock;

`ifndef SYNTHESIS
  mrb_rowlock_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) park_valid |-> park_room);
  mrb_rowlock_hold_no_park_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(park_valid && release_valid && park_lock == release_lock));
  for (genvar l = 0; l < NumLocks; l++) begin : g_lock_check
    mrb_rowlock_held_until_release :
    assert property (@(posedge clk) disable iff (!rst_n) list_valid_q[l] |-> lock_blocking[l]);
  end
`endif

endmodule

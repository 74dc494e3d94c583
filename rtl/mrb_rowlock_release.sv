module mrb_rowlock_release
  import mrb_pkg::*;
  import mrb_rowlock_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    localparam int unsigned NumLocks = Cfg.row_locks,
    localparam int unsigned LockIdxWidth = $clog2(NumLocks)
) (
    input logic clk,
    input logic rst_n,
    input logic [NumLocks-1:0] release_req,
    input lock_key_t [NumLocks-1:0] entry_key,
    // read only by the assertions
    input logic [NumLocks-1:0] entry_held,
    output logic inval_valid,
    output row_inval_t inval,
    input logic inval_ready,
    input logic inval_done,
    output logic done_valid,
    output logic [LockIdxWidth-1:0] done_idx
);

  typedef logic [LockIdxWidth-1:0] lock_idx_t;

  logic [NumLocks-1:0] picked_q;
  logic [NumLocks-1:0] candidates;
  logic inval_pick;
  lock_idx_t next_idx;
  logic inval_fire;
  logic inval_valid_q;
  lock_idx_t inval_idx_q;
  logic wait_valid_q;
  lock_idx_t wait_idx_q;
  logic done_valid_q;
  lock_idx_t done_idx_q;

  assign candidates = release_req & ~picked_q;
  assign inval_valid = inval_valid_q && !wait_valid_q;
  assign inval = '{table_id: entry_key[inval_idx_q].table_id, row: entry_key[inval_idx_q].row};
  assign inval_fire = inval_valid && inval_ready;

  // Releases are picked round robin. A lowest-entry pick let optimizer releases
  // of low entries, freed and taken again, hold back a higher entry for ever.
  mrb_rr_arb #(
      .Width(NumLocks)
  ) u_inval (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (candidates),
      .advance    (inval_pick),
      .grant      (),
      .grant_index(next_idx),
      .grant_valid()
  );

  // the next entry is picked while the cache works on the last one
  assign inval_pick = (!inval_valid_q || inval_fire) && candidates != '0;

  assign done_valid = done_valid_q;
  assign done_idx   = done_idx_q;

  // one invalidation at the cache at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked_q <= '0;
      inval_valid_q <= 1'b0;
      inval_idx_q <= '0;
      wait_valid_q <= 1'b0;
      wait_idx_q <= '0;
      done_valid_q <= 1'b0;
      done_idx_q <= '0;
    end else begin
      if (inval_fire) inval_valid_q <= 1'b0;
      if (inval_pick) begin
        inval_valid_q <= 1'b1;
        inval_idx_q <= next_idx;
        picked_q[next_idx] <= 1'b1;
      end

      if (inval_fire) begin
        wait_valid_q <= !inval_done;
        wait_idx_q   <= inval_idx_q;
      end else if (inval_done) begin
        wait_valid_q <= 1'b0;
      end

      done_valid_q <= inval_done;
      done_idx_q   <= wait_valid_q ? wait_idx_q : inval_idx_q;
      if (done_valid_q) picked_q[done_idx_q] <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  mrb_rowlock_release_one :
  assert property (@(posedge clk) disable iff (!rst_n) inval_done |-> wait_valid_q || inval_fire);
  mrb_rowlock_release_inval_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      inval_valid && !inval_ready |=> inval_valid && $stable(
      inval
  ));
  mrb_rowlock_release_blocking :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!inval_valid_q || entry_held[inval_idx_q]) && (!wait_valid_q || entry_held[wait_idx_q]) &&
      (!done_valid_q || entry_held[done_idx_q]));
  mrb_rowlock_release_picked :
  assert property (@(posedge clk) disable iff (!rst_n) (picked_q & ~release_req) == '0);
`endif

endmodule

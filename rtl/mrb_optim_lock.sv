module mrb_optim_lock
  import mrb_pkg::*;
  import mrb_optim_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbTrainCfg,
    localparam int unsigned NumTickets = Cfg.optim_rows
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           alloc_valid,
    input  opt_ticket_t                    alloc_ticket,
    input  opt_key_t                       alloc_key,
    input  logic          [NumTickets-1:0] release_ready,
    output logic                           release_pick,
    output opt_ticket_t                    release_ticket,
    output logic                           lock_valid,
    output opt_lock_cmd_t                  lock,
    input  logic                           lock_ready
);

  typedef logic [NumTickets-1:0] ticket_mask_t;

  // Every live ticket keeps its key. The newest ticket of a key is its tail, and
  // each older one points to the next, which waits for the older one's release.
  opt_key_t key_q[NumTickets];
  ticket_mask_t tail_q;
  ticket_mask_t waiting_q;
  ticket_mask_t deferred_q;
  ticket_mask_t next_valid_q;
  opt_ticket_t next_q[NumTickets];

  logic new_valid_q;
  opt_ticket_t new_ticket_q;
  opt_key_t new_key_q;
  ticket_mask_t tail_hit;
  logic new_deferred;

  logic release_stage_q;
  opt_ticket_t release_stage_ticket_q;
  logic release_out;
  opt_ticket_t release_next;

  ticket_mask_t lock_request;
  ticket_mask_t lock_grant;
  opt_ticket_t lock_pick_ticket;
  logic lock_pick;
  logic lock_stage_q;
  opt_ticket_t lock_stage_ticket_q;
  logic lock_out;
  logic lock_load;

  // tail compare, a cycle after the allocation
  for (genvar t = 0; t < NumTickets; t++) begin : g_compare
    assign tail_hit[t] = new_valid_q && tail_q[t] && key_q[t] == new_key_q;
  end

  // A tail whose release goes out in the compare cycle no longer holds the row, so the
  // new ticket is not deferred behind it.
  assign new_deferred = tail_hit != '0 && !(release_out && tail_hit[release_stage_ticket_q]);

  // a release waits a cycle for its key and then goes ahead of the locks, picked round robin
  // since tickets are in no age order
  assign release_pick = !release_stage_q && release_ready != '0;

  mrb_rr_arb #(
      .Width(NumTickets)
  ) u_release_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (release_ready),
      .advance    (release_pick),
      .grant      (),
      .grant_index(release_ticket),
      .grant_valid()
  );

  assign lock_load = !lock_valid || lock_ready;
  assign release_out = lock_load && release_stage_q;
  assign release_next = next_q[release_stage_ticket_q];

  // lock pick over every ticket not waiting for a release, in any order between rows
  assign lock_request = waiting_q & ~deferred_q;
  assign lock_out = lock_load && !release_stage_q && lock_stage_q;
  assign lock_pick = (!lock_stage_q || lock_out) && lock_request != '0;

  mrb_rr_arb #(
      .Width(NumTickets)
  ) u_lock_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (lock_request),
      .advance    (lock_pick),
      .grant      (lock_grant),
      .grant_index(lock_pick_ticket),
      .grant_valid()
  );

  // ticket state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_valid_q  <= 1'b0;
      new_ticket_q <= '0;
      new_key_q    <= '0;
      tail_q       <= '0;
      waiting_q    <= '0;
      deferred_q   <= '0;
      next_valid_q <= '0;
      for (int t = 0; t < NumTickets; t++) begin
        key_q[t]  <= '0;
        next_q[t] <= '0;
      end
    end else begin
      // allocation
      new_valid_q <= alloc_valid;
      if (alloc_valid) begin
        new_ticket_q        <= alloc_ticket;
        new_key_q           <= alloc_key;
        key_q[alloc_ticket] <= alloc_key;
      end

      // the new ticket becomes the tail of its key
      if (new_valid_q) begin
        tail_q[new_ticket_q]     <= 1'b1;
        waiting_q[new_ticket_q]  <= 1'b1;
        deferred_q[new_ticket_q] <= new_deferred;
      end
      for (int t = 0; t < NumTickets; t++) begin
        if (tail_hit[t]) begin
          tail_q[t]       <= 1'b0;
          next_valid_q[t] <= 1'b1;
          next_q[t]       <= new_ticket_q;
        end
        if (lock_pick && lock_grant[t]) waiting_q[t] <= 1'b0;
      end

      // a release frees the next ticket of its key; it comes last so that it wins over a
      // tail hit in the same cycle
      if (release_out) begin
        tail_q[release_stage_ticket_q]       <= 1'b0;
        next_valid_q[release_stage_ticket_q] <= 1'b0;
        if (next_valid_q[release_stage_ticket_q]) deferred_q[release_next] <= 1'b0;
      end
    end
  end

  // command stages and the output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid             <= 1'b0;
      lock                   <= '0;
      release_stage_q        <= 1'b0;
      release_stage_ticket_q <= '0;
      lock_stage_q           <= 1'b0;
      lock_stage_ticket_q    <= '0;
    end else begin
      if (release_pick) begin
        release_stage_q        <= 1'b1;
        release_stage_ticket_q <= release_ticket;
      end
      if (lock_pick) begin
        lock_stage_q        <= 1'b1;
        lock_stage_ticket_q <= lock_pick_ticket;
      end else if (lock_out) begin
        lock_stage_q <= 1'b0;
      end
      if (lock_load) begin
        lock_valid <= release_stage_q || lock_stage_q;
        if (release_stage_q) begin
          release_stage_q <= 1'b0;
          lock <= '{
              op: LockOpRelease,
              table_id: key_q[release_stage_ticket_q].table_id,
              row: key_q[release_stage_ticket_q].row,
              ticket: release_stage_ticket_q
          };
        end else begin
          lock <= '{
              op: LockOpLock,
              table_id: key_q[lock_stage_ticket_q].table_id,
              row: key_q[lock_stage_ticket_q].row,
              ticket: lock_stage_ticket_q
          };
        end
      end
    end
  end

`ifndef SYNTHESIS
  ticket_mask_t live_q;
  ticket_mask_t sent_q;
  ticket_mask_t picked_q;
  ticket_mask_t has_previous;
  logic previous_twice;
  logic row_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q   <= '0;
      sent_q   <= '0;
      picked_q <= '0;
    end else begin
      if (alloc_valid) begin
        live_q[alloc_ticket]   <= 1'b1;
        picked_q[alloc_ticket] <= 1'b0;
      end
      if (lock_pick) picked_q[lock_pick_ticket] <= 1'b1;
      if (lock_out) sent_q[lock_stage_ticket_q] <= 1'b1;
      if (release_out) begin
        live_q[release_stage_ticket_q] <= 1'b0;
        sent_q[release_stage_ticket_q] <= 1'b0;
      end
    end
  end

  always_comb begin
    has_previous   = '0;
    previous_twice = 1'b0;
    for (int t = 0; t < NumTickets; t++) begin
      if (next_valid_q[t]) begin
        previous_twice = previous_twice || has_previous[next_q[t]];
        has_previous[next_q[t]] = 1'b1;
      end
    end
  end

  always_comb begin
    row_sent = 1'b0;
    for (int t = 0; t < NumTickets; t++) begin
      row_sent = row_sent || (sent_q[t] && key_q[t] == key_q[lock_stage_ticket_q]);
    end
  end

  mrb_optim_lock_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_valid && !lock_ready |=> lock_valid && $stable(
      lock
  ));
  mrb_optim_lock_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tail_hit));

  // mrb_optim frees a ticket only after its release acknowledge, so its state is clear by then
  mrb_optim_lock_alloc_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> !live_q[alloc_ticket] && !(new_valid_q && new_ticket_q == alloc_ticket));
  mrb_optim_lock_freed_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((tail_q | waiting_q | deferred_q | next_valid_q | sent_q) & ~live_q) == '0);
  mrb_optim_lock_deferred_linked :
  assert property (@(posedge clk) disable iff (!rst_n)
      deferred_q == has_previous && !previous_twice);
  mrb_optim_lock_picked_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_pick |-> live_q[lock_pick_ticket] && !picked_q[lock_pick_ticket]);
  mrb_optim_lock_one_per_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_out |-> !row_sent && !has_previous[lock_stage_ticket_q]);
  mrb_optim_lock_release_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_out |-> sent_q[release_stage_ticket_q] && !waiting_q[release_stage_ticket_q]);
`endif

endmodule

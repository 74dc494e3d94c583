module mrb_rowlock_order
  import mrb_pkg::*;
  import mrb_rowlock_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter int unsigned HostLocks = 32,
    localparam int unsigned NumLocks = Cfg.row_locks,
    localparam int unsigned VoidWidth = $clog2(Cfg.optim_rows + 2),
    localparam int unsigned ShareWidth = $clog2(NumLocks + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           active,
    input  logic                           host_lock_valid,
    input  logic                           host_hold,
    input  logic                           host_place,
    output logic                           host_room,
    output logic                           host_place_ready,
    input  logic          [ VoidWidth-1:0] void_count,
    input  logic                           void_skip,
    input  logic                           host_released,
    input  logic                           opt_lock_valid,
    input  opt_lock_cmd_t                  opt_lock,
    output logic                           opt_lock_ready,
    input  logic          [  NumLocks-1:0] free_mask,
    input  logic          [  NumLocks-1:0] entry_host,
    input  logic                           insert_fire,
    input  logic          [           1:0] engine_inserts,
    output logic                           entry_room,
    output logic                           order_valid,
    output order_t                         order_head,
    input  logic                           order_pop,
    input  logic                           key_read,
    output lock_key_t                      key_rdata,
    output logic          [ShareWidth-1:0] host_held,
    output logic          [ShareWidth-1:0] opt_held,
    output logic          [ShareWidth-1:0] entries_held
);

  localparam int unsigned NumTickets = Cfg.optim_rows;
  localparam int unsigned OrderDepth = NumTickets + 1;
  localparam int unsigned OptLocks = NumLocks - HostLocks;

  typedef logic [ShareWidth-1:0] share_t;

  share_t host_used_q;
  share_t opt_used_q;
  share_t opt_freed_q;
  share_t entries_used_q;
  share_t entries_freed_q;
  logic host_turn_q;
  logic host_lock_offer;
  logic opt_room;
  logic opt_intake_ready;
  logic opt_intake_valid;
  opt_ticket_t opt_intake_ticket;
  logic opt_lock_offer;
  logic opt_place;
  logic opt_key_write;
  logic order_push;
  order_t order_push_data;
  logic order_push_ready;

  // shares; a relock placed in order and then found held is void, and counts no more
  assign host_held = host_used_q - share_t'(void_count);
  assign host_room = host_held < share_t'(HostLocks);
  assign opt_room = opt_used_q < share_t'(OptLocks);
  assign opt_lock_offer = opt_intake_valid && opt_room;

  // A host lock held back by an acknowledge does not compete, so the optimizer
  // takes that cycle and the host has the next turn.
  assign host_lock_offer = host_lock_valid && host_room && active && !host_hold;
  assign host_place_ready = host_room && order_push_ready && !(opt_lock_offer && !host_turn_q);
  assign opt_place = opt_lock_offer && order_push_ready && !(host_lock_offer && host_turn_q);
  assign order_push = host_place || opt_place;
  assign order_push_data = '{host: host_place, ticket: opt_intake_ticket};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_turn_q <= 1'b0;
    end else if (host_place && opt_lock_offer) begin
      host_turn_q <= 1'b0;
    end else if (opt_place && host_lock_valid && host_room) begin
      host_turn_q <= 1'b1;
    end
  end

  // optimizer locks leave the channel at once and wait here for a share
  // entry, because a lock stalled on the channel would hold back the releases
  // that free the share
  assign opt_lock_ready = active && (opt_lock.op != LockOpLock || opt_intake_ready);
  assign opt_key_write  = opt_lock_valid && opt_lock_ready && opt_lock.op == LockOpLock;

  mrb_fifo #(
      .T    (opt_ticket_t),
      .Depth(NumTickets)
  ) u_opt_intake (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (opt_lock.ticket),
      .push_valid(opt_key_write),
      .push_ready(opt_intake_ready),
      .pop_data  (opt_intake_ticket),
      .pop_valid (opt_intake_valid),
      .pop_ready (opt_place),
      .count     ()
  );

  // Each client owns a share of the entries, counted from placement. An
  // optimizer lock counts until its entry or ghost is freed, so its ghosts never
  // keep a host lock from an entry. A host lock stops counting at its release
  // acknowledge, and its ghost is covered by the entry count below instead.
  // Frees are subtracted a cycle late, which only delays the next placement.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_used_q <= '0;
      opt_used_q  <= '0;
      opt_freed_q <= '0;
    end else begin
      opt_freed_q <= share_t'($countones(free_mask & ~entry_host));
      host_used_q <= host_used_q + share_t'(host_place) - share_t'(void_skip) -
          share_t'(host_released);
      opt_used_q <= opt_used_q + share_t'(opt_place) - opt_freed_q;
    end
  end

  // entries in use or about to be inserted, so that the engine takes a lock from
  // order only when it will find a vacant entry
  assign entry_room = entries_used_q + share_t'(engine_inserts) < share_t'(NumLocks);
  assign opt_held = opt_used_q;
  assign entries_held = entries_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_used_q  <= '0;
      entries_freed_q <= '0;
    end else begin
      entries_freed_q <= share_t'($countones(free_mask));
      entries_used_q  <= entries_used_q + share_t'(insert_fire) - entries_freed_q;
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
      .pop_valid (order_valid),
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
      .write_enable(opt_key_write),
      .write_addr  (opt_lock.ticket),
      .wdata       (key_of(opt_lock.table_id, opt_lock.row))
  );

`ifndef SYNTHESIS
  mrb_rowlock_share_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(host_held) <= HostLocks && 32'(opt_used_q) <= OptLocks &&
      32'(void_count) <= 32'(host_used_q));
  mrb_rowlock_entries_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(entries_used_q) <= NumLocks);
  mrb_rowlock_host_place :
  assert property (@(posedge clk) disable iff (!rst_n) host_place |-> host_place_ready);
  mrb_rowlock_opt_lock_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      opt_lock_valid && !opt_lock_ready |=> opt_lock_valid && $stable(
      opt_lock
  ));
`endif

endmodule

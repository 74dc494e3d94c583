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
    output logic                           queue_room,
    input  logic          [NumTickets-1:0] release_ready,
    output logic                           release_pick,
    output opt_ticket_t                    release_ticket,
    output logic                           lock_valid,
    output opt_lock_cmd_t                  lock,
    input  logic                           lock_ready
);

  localparam int unsigned LockQueueDepth = 4;

  typedef struct packed {
    opt_ticket_t ticket;
    opt_key_t    key;
  } lock_req_t;

  opt_key_t key_rdata;
  lock_req_t lock_in;
  lock_req_t lock_head;
  logic lock_head_valid;
  logic lock_pop;
  logic [$clog2(LockQueueDepth+1)-1:0] lock_count;
  logic release_stage_q;
  opt_ticket_t release_stage_ticket_q;
  logic lock_load;

  mrb_ram_1r1w #(
      .Width($bits(opt_key_t)),
      .Depth(NumTickets)
  ) u_keys (
      .clk         (clk),
      .read_enable (release_pick),
      .read_addr   (release_ticket),
      .rdata       (key_rdata),
      .write_enable(alloc_valid),
      .write_addr  (alloc_ticket),
      .wdata       (alloc_key)
  );

  assign lock_in = '{ticket: alloc_ticket, key: alloc_key};
  assign queue_room = lock_count < ($bits(lock_count))'(LockQueueDepth);

  mrb_fifo #(
      .T             (lock_req_t),
      .Depth         (LockQueueDepth),
      .PushNeverWaits(1'b1)
  ) u_lock_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (lock_in),
      .push_valid(alloc_valid),
      .push_ready(),
      .pop_data  (lock_head),
      .pop_valid (lock_head_valid),
      .pop_ready (lock_pop),
      .count     (lock_count)
  );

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
  assign lock_pop  = lock_load && !release_stage_q && lock_head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid             <= 1'b0;
      lock                   <= '0;
      release_stage_q        <= 1'b0;
      release_stage_ticket_q <= '0;
    end else begin
      if (release_pick) begin
        release_stage_q        <= 1'b1;
        release_stage_ticket_q <= release_ticket;
      end
      if (lock_load) begin
        lock_valid <= release_stage_q || lock_head_valid;
        if (release_stage_q) begin
          release_stage_q <= 1'b0;
          lock <= '{
              op: LockOpRelease,
              table_id: key_rdata.table_id,
              row: key_rdata.row,
              ticket: release_stage_ticket_q
          };
        end else begin
          lock <= '{
              op: LockOpLock,
              table_id: lock_head.key.table_id,
              row: lock_head.key.row,
              ticket: lock_head.ticket
          };
        end
      end
    end
  end

`ifndef SYNTHESIS
  mrb_optim_lock_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_valid && !lock_ready |=> lock_valid && $stable(
      lock
  ));
`endif

endmodule

module mrb_rowlock_formal
  import mrb_pkg::*;
  import mrb_rowlock_pkg::*;
(
    input logic clk,
    input logic lock_cmd_valid,
    input lock_op_e lock_cmd_op,
    input logic lock_cmd_row,
    input logic opt_lock_valid,
    input lock_op_e opt_lock_op,
    input logic opt_lock_row,
    input logic opt_lock_ticket,
    input logic [NumPorts-1:0] req_valid,
    input logic [NumPorts-1:0] req_row,
    input logic [NumPorts-1:0] req_slot,
    input logic [NumPorts-1:0][1:0] req_seq,
    input logic [NumPorts-1:0] req_direct,
    input logic [NumPorts-1:0] checked_ready,
    input logic [NumPorts-1:0] delivered_valid,
    input logic [NumPorts-1:0] delivered_epoch,
    input logic inval_ready,
    input logic inval_done,
    input logic token_pipe_in,
    input logic token_slot_in,
    input logic [1:0] token_seq_in
);

  // The release run has two lock entries, one per share and one optimizer ticket, so that it
  // reaches a second grant of a row after the first one's release.
`ifdef ROWLOCK_RELEASE_RUN
  localparam int unsigned Entries = 2;
  localparam int unsigned Tickets = 1;
  localparam int unsigned HostLocks = 1;
`else
  localparam int unsigned Entries = 4;
  localparam int unsigned Tickets = 2;
  localparam int unsigned HostLocks = 2;
`endif

  // A relock at the full host share waits for the lock engine to empty before its lookup. The
  // release run reaches it, and it can be taken 6 cycles after lock_cmd_valid, a cycle later
  // than a bound of 6 allows.
`ifdef ROWLOCK_RELEASE_RUN
  localparam int unsigned CommandBound = 8;
`else
  localparam int unsigned CommandBound = 6;
`endif

  // The hold pool of four reads per pipe is below the sizing rule, which serves mrb_fetch
  // only. A read is taken only with a claim on the pool, so the check never overflows it.
  function automatic mrb_cfg_t formal_cfg();
    mrb_cfg_t cfg;
    cfg = MrbDefaultCfg;
    cfg.row_locks = Entries;
    cfg.optim_rows = Tickets;
    cfg.slots_per_pipe = 2;
    cfg.hold_entries = 8;
    return cfg;
  endfunction

  localparam mrb_cfg_t Cfg = formal_cfg();
  localparam int unsigned CountWidth = 5;
  localparam int unsigned LeaveSlack = 8;

  logic rst_n;
  logic reset_done_q = 1'b0;

  lock_cmd_t lock_cmd;
  opt_lock_cmd_t opt_lock;
  row_req_t [NumPorts-1:0] req;
  logic lock_cmd_ready;
  logic lock_cmd_full;
  logic lock_ack;
  logic release_ack;
  logic opt_lock_ready;
  logic opt_ack_valid;
  opt_lock_ack_t opt_ack;
  logic [NumPorts-1:0] req_ready;
  logic [NumPorts-1:0] checked_valid;
  row_req_t [NumPorts-1:0] checked;
  logic [NumPorts-1:0] park_valid;
  slot_t [NumPorts-1:0] park_slot;
  logic [NumPorts-1:0] unpark_valid;
  slot_t [NumPorts-1:0] unpark_slot;
  logic inval_valid;
  row_inval_t inval;
  logic [NumPorts-1:0] hold_event;

  // the followed request: its pipe, slot and sequence number are chosen in the reset cycle
  logic token_pipe_q;
  logic token_slot_q;
  logic [1:0] token_seq_q;
  logic [NumPorts-1:0] token_pick;
  logic token_taken_q;

  // reset in the first cycle only
  always_ff @(posedge clk) reset_done_q <= 1'b1;
  assign rst_n = reset_done_q;

  mrb_rowlock #(
      .Cfg      (Cfg),
      .HostLocks(HostLocks)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .lock_cmd_valid (lock_cmd_valid),
      .lock_cmd       (lock_cmd),
      .lock_cmd_ready (lock_cmd_ready),
      .lock_cmd_full  (lock_cmd_full),
      .lock_ack       (lock_ack),
      .release_ack    (release_ack),
      .opt_lock_valid (opt_lock_valid),
      .opt_lock       (opt_lock),
      .opt_lock_ready (opt_lock_ready),
      .opt_ack_valid  (opt_ack_valid),
      .opt_ack        (opt_ack),
      .req_valid      (req_valid),
      .req            (req),
      .req_ready      (req_ready),
      .checked_valid  (checked_valid),
      .checked        (checked),
      .checked_ready  (checked_ready),
      .park_valid     (park_valid),
      .park_slot      (park_slot),
      .unpark_valid   (unpark_valid),
      .unpark_slot    (unpark_slot),
      .delivered_valid(delivered_valid),
      .delivered_epoch(delivered_epoch),
      .inval_valid    (inval_valid),
      .inval          (inval),
      .inval_ready    (inval_ready),
      .inval_done     (inval_done),
      .hold_event     (hold_event)
  );

  mrb_rowlock_props #(
      .Cfg         (Cfg),
      .HostSlots   (HostLocks),
      .CountWidth  (CountWidth),
      .LeaveSlack  (LeaveSlack),
      .CommandBound(CommandBound)
  ) u_props (
      .clk            (clk),
      .rst_n          (rst_n),
      .lock_cmd_valid (lock_cmd_valid),
      .lock_cmd       (lock_cmd),
      .lock_cmd_ready (lock_cmd_ready),
      .lock_cmd_full  (lock_cmd_full),
      .lock_ack       (lock_ack),
      .release_ack    (release_ack),
      .opt_lock_valid (opt_lock_valid),
      .opt_lock       (opt_lock),
      .opt_lock_ready (opt_lock_ready),
      .opt_ack_valid  (opt_ack_valid),
      .opt_ack        (opt_ack),
      .req_valid      (req_valid),
      .req            (req),
      .req_ready      (req_ready),
      .checked_valid  (checked_valid),
      .checked        (checked),
      .checked_ready  (checked_ready),
      .delivered_valid(delivered_valid),
      .delivered_epoch(delivered_epoch),
      .inval_valid    (inval_valid),
      .inval_ready    (inval_ready),
      .inval_done     (inval_done),
      .token_pick     (token_pick),
      .lock_blocking  (u_dut.entry_valid_q & u_dut.entry_blocking_q),
      .lock_key       (u_dut.entry_key_q),
      .lock_done_valid(u_dut.done_valid),
      .lock_done_idx  (u_dut.done_idx)
  );

  // Keys are rows 0 and 1 of table 0, and requests carry their key, slot, sequence number
  // and direct flag only, so that the fields left out are constants the tools remove. A
  // request is held until it is taken, and the rest of the contract is the checker's.
  always_comb begin
    lock_cmd = '{op: lock_cmd_op, table_id: '0, row: row_t'(lock_cmd_row)};
    opt_lock = '{
        op: opt_lock_op,
        table_id: '0,
        row: row_t'(opt_lock_row),
        ticket: opt_ticket_t'(opt_lock_ticket)
    };
    for (int p = 0; p < NumPorts; p++) begin
      req[p] = '0;
      req[p].row = row_t'(req_row[p]);
      req[p].slot = slot_t'(req_slot[p]);
      req[p].seq = seq_t'(req_seq[p]);
      req[p].direct = req_direct[p];
    end
  end

  always_comb begin
    assume (u_props.host_cmd_ok);
    assume (u_props.opt_cmd_ok);
    assume (u_props.delivered_ok);
    assume (u_props.inval_done_ok);
  end

`ifdef ROWLOCK_RELEASE_RUN
  // The release run starts with a host lock of row 0 acknowledged, the token, a read of row 0 on
  // pipe 0, held by it and the host's release of the row acknowledged, with nothing else at the
  // ports. Every input is then free, but every lock and read stays on row 0.
  typedef enum logic [1:0] {
    StartLock,
    StartRead,
    StartRelease,
    StartFree
  } start_e;

  start_e start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= StartLock;
    end else if (start_q == StartLock && lock_ack) begin
      start_q <= StartRead;
    end else if (start_q == StartRead && hold_event[0]) begin
      start_q <= StartRelease;
    end else if (start_q == StartRelease && release_ack) begin
      start_q <= StartFree;
    end
  end

  always_comb begin
    assume (!lock_cmd_row && !opt_lock_row && req_row == '0);
    if (start_q != StartFree) begin
      assume (!opt_lock_valid && !req_valid[1] && checked_ready == '1 && delivered_valid == '0);
      assume (inval_ready && inval_done == u_props.inval_open_q);
    end
    if (start_q == StartLock) begin
      assume (lock_cmd_valid == !u_props.host_cmd_valid_q && lock_cmd_op == LockOpLock);
    end
    if (start_q == StartRead) begin
      assume (!lock_cmd_valid && token_pipe_q == 1'b0);
      assume (req_valid[0] == !token_taken_q && token_pick[0] && !req_direct[0]);
    end else if (start_q != StartFree) begin
      assume (!req_valid[0]);
    end
    if (start_q == StartRelease) begin
      assume (lock_cmd_valid == !u_props.host_cmd_valid_q && lock_cmd_op == LockOpRelease);
    end
  end
`endif

  // the token's slot and sequence number are accepted once, on the token's pipe
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      token_pick[p] = token_pipe_q == p[0] && req_slot[p] == token_slot_q &&
          req_seq[p] == token_seq_q;
      if (req_valid[p] && req_ready[p] && req_slot[p] == token_slot_q &&
          req_seq[p] == token_seq_q) begin
        assume (!token_taken_q && token_pipe_q == p[0]);
      end
    end
    if (&(req_valid & req_ready)) begin
      assume (req_slot[0] != token_slot_q || req_seq[0] != token_seq_q ||
              req_slot[1] != token_slot_q || req_seq[1] != token_seq_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!reset_done_q) begin
      token_pipe_q <= token_pipe_in;
      token_slot_q <= token_slot_in;
      token_seq_q  <= token_seq_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_taken_q <= 1'b0;
    end else if ((req_valid & req_ready & token_pick) != '0) begin
      token_taken_q <= 1'b1;
    end
  end

  logic [NumPorts-1:0] req_wait_q;
  row_req_t [NumPorts-1:0] req_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wait_q <= '0;
      req_last_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        req_wait_q[p] <= req_valid[p] && !req_ready[p];
        req_last_q[p] <= req[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      if (req_wait_q[p]) assume (req_valid[p] && req[p] == req_last_q[p]);
    end
  end

  // reachability of the cases the properties speak about
  logic parked_q;
  logic delivered_q;
  logic released_q;
  logic [NumPorts-1:0] reentry_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_q <= 1'b0;
      delivered_q <= 1'b0;
      released_q <= 1'b0;
    end else begin
      if (hold_event != '0) parked_q <= 1'b1;
      if (delivered_valid != '0) delivered_q <= 1'b1;
      if (u_dut.done_valid) released_q <= 1'b1;
    end
  end

  assign reentry_pass = u_dut.u_check.b_reentered_q & u_dut.u_check.b_pass;

  host_grant_seen :
  cover property (@(posedge clk) rst_n && u_props.host_new_grant && delivered_q);
  opt_grant_seen :
  cover property (@(posedge clk) rst_n && u_props.opt_grant && delivered_q);
  host_release_seen :
  cover property (@(posedge clk) rst_n && release_ack && u_props.host_leaving != '0);
  opt_release_seen :
  cover property (@(posedge clk) rst_n && u_props.opt_release_done);
  held_leaves :
  cover property (@(posedge clk) rst_n && parked_q && u_props.g_pipe[0].token_depart);
  held_reenters :
  cover property (@(posedge clk) rst_n && reentry_pass != '0);
  second_grant :
  cover property (@(posedge clk) rst_n && released_q && (u_props.host_new_grant || u_props.opt_grant));

endmodule

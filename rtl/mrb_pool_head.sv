module mrb_pool_head
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    localparam int unsigned Slots = Cfg.slots_per_pipe,
    localparam int unsigned HeadPorts = 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         open_valid,
    input  slot_t                        open_slot,
    input  logic                         open_ordered,
    input  logic                         row_valid,
    input  slot_t                        row_slot,
    input  seq_t                         row_seq,
    input  logic                         row_last,
    output logic                         row_end,
    input  logic                         accept,
    input  logic                         retire_valid,
    // verilator lint_off UNUSEDSIGNAL
    // a retired run moves the head whatever its kind
    input  row_retire_t                  retire,
    // verilator lint_on UNUSEDSIGNAL
    output logic                         retire_ready,
    input  slot_t                        stage_slot,
    input  seq_t                         stage_seq,
    output logic                         stage_ordered,
    output logic                         stage_hold,
    output logic                         stage_head,
    output logic         [HeadPorts-1:0] moved_valid,
    output slot_t        [HeadPorts-1:0] moved_slot,
    output seq_t         [HeadPorts-1:0] moved_seq,
    input  logic         [HeadPorts-1:0] moved_found,
    output logic         [    Slots-1:0] settling,
    output logic                         head_valid,
    output head_update_t                 head
);

  localparam int unsigned RowEndPort = 0;
  localparam int unsigned RetirePort = 1;
  localparam int unsigned SlotIndexWidth = Slots > 1 ? $clog2(Slots) : 1;

  // next position per bag and one retired run waiting for it
  logic         [         Slots-1:0] ordered_q;
  seq_t                              head_q          [Slots];
  logic         [         Slots-1:0] head_window_q;
  logic         [         Slots-1:0] run_valid_q;
  seq_t                              run_start_q     [Slots];
  seq_t                              run_end_q       [Slots];
  logic         [     HeadPorts-1:0] moved_q;
  slot_t        [     HeadPorts-1:0] moved_slot_q;
  seq_t         [     HeadPorts-1:0] moved_seq_q;
  logic         [         Slots-1:0] moved_slots_q;
  logic         [         Slots-1:0] run_ready;
  logic         [         Slots-1:0] run_grant;
  logic                              run_fire;
  seq_t                              run_end;
  slot_t                             run_slot;
  logic         [SlotIndexWidth-1:0] run_index;
  logic                              retire_fire;
  logic         [         Slots-1:0] retire_blocked;
  logic         [         Slots-1:0] retire_hit;
  seq_t                              retire_end;

  // head updates out
  logic         [         Slots-1:0] head_pending_q;
  logic         [         Slots-1:0] head_send_grant;
  seq_t                              head_send_seq;
  logic                              head_send;
  slot_t                             head_send_slot;
  logic         [SlotIndexWidth-1:0] head_send_index;
  logic                              head_valid_q;
  head_update_t                      head_q_out;

  // A beat waits one cycle while its own bag's head moves, because the window
  // reports whether the new head row is stored only in the cycle after.
  assign stage_ordered = ordered_q[stage_slot];
  assign stage_hold = stage_ordered &&
      ((moved_q[RowEndPort] && moved_slot_q[RowEndPort] == stage_slot) ||
       (moved_q[RetirePort] && moved_slot_q[RetirePort] == stage_slot));
  assign stage_head = stage_seq == head_q[stage_slot] && !head_window_q[stage_slot];

  assign row_end = row_valid && ordered_q[row_slot] && row_last;
  assign moved_valid = moved_q;
  assign moved_slot = moved_slot_q;
  assign moved_seq = moved_seq_q;

  // Head updates go out one a cycle with the slot's current head, so a late
  // update never moves the fetch side's head backwards. A bag's done waits
  // until its head has settled and been sent, so no update reaches a slot
  // after it is reused.
  mrb_prio_enc #(
      .Width(Slots)
  ) u_head_pick (
      .request    (head_pending_q),
      .grant      (head_send_grant),
      .grant_index(head_send_index),
      .grant_valid(head_send),
      .above      ()
  );

  assign head_send_slot = slot_t'(head_send_index);

  // the picked slot's state is read through the one-hot grant, not the index
  always_comb begin
    head_send_seq = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      head_send_seq = head_send_seq | (head_send_grant[slot] ? head_q[slot] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_pending_q <= '0;
      head_valid_q   <= 1'b0;
      head_q_out     <= '0;
    end else begin
      head_valid_q <= head_send;
      if (head_send) begin
        head_q_out.slot <= head_send_slot;
        head_q_out.seq  <= head_send_seq;
      end
      for (int slot = 0; slot < Slots; slot++) begin
        if (head_send_grant[slot]) head_pending_q[slot] <= 1'b0;
      end
      for (int port = 0; port < HeadPorts; port++) begin
        if (moved_q[port]) head_pending_q[moved_slot_q[port]] <= 1'b1;
      end
    end
  end

  assign head_valid = head_valid_q;
  assign head = head_q_out;

  // a slot settles once its head has stopped moving and been sent
  assign settling = head_pending_q | run_valid_q | moved_slots_q;

  // head moves: a row end, or a retired run that the head has reached
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      run_ready[slot] = run_valid_q[slot] && run_start_q[slot] == head_q[slot];
    end
  end

  mrb_prio_enc #(
      .Width(Slots)
  ) u_run_pick (
      .request    (run_ready),
      .grant      (run_grant),
      .grant_index(run_index),
      .grant_valid(run_fire),
      .above      ()
  );

  assign run_slot = slot_t'(run_index);

  always_comb begin
    run_end = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      run_end = run_end | (run_grant[slot] ? run_end_q[slot] : '0);
    end
  end

  // Every slot compares its own waiting run, so the retire slot selects a
  // single bit and retire_ready drives only the predecode of the write.
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      retire_blocked[slot] = ordered_q[slot] && run_valid_q[slot] && run_end_q[slot] != retire.seq;
    end
  end

  assign retire_ready = accept && !retire_blocked[retire.slot];
  assign retire_fire  = retire_valid && retire_ready;
  assign retire_end   = retire.seq + seq_t'(retire.count);

  mrb_pool_decode #(
      .Slots(Slots)
  ) u_retire_decode (
      .valid(retire_fire),
      .slot (retire.slot),
      .hit  (retire_hit)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordered_q     <= '0;
      head_window_q <= '0;
      run_valid_q   <= '0;
      moved_q       <= '0;
      moved_slot_q  <= '0;
      moved_seq_q   <= '0;
      moved_slots_q <= '0;
      for (int slot = 0; slot < Slots; slot++) begin
        head_q[slot]      <= '0;
        run_start_q[slot] <= '0;
        run_end_q[slot]   <= '0;
      end
    end else begin
      for (int port = 0; port < HeadPorts; port++) begin
        if (moved_found[port]) head_window_q[moved_slot_q[port]] <= 1'b1;
      end

      moved_q[RowEndPort] <= row_end;
      if (row_end) begin
        head_q[row_slot] <= row_seq + 1'b1;
        head_window_q[row_slot] <= 1'b0;
        moved_slot_q[RowEndPort] <= row_slot;
        moved_seq_q[RowEndPort] <= row_seq + 1'b1;
      end

      moved_q[RetirePort] <= run_fire;
      for (int slot = 0; slot < Slots; slot++) begin
        moved_slots_q[slot] <= run_grant[slot] || (row_end && row_slot == slot_t'(slot));
        if (run_grant[slot]) begin
          head_q[slot]      <= run_end_q[slot];
          run_valid_q[slot] <= 1'b0;
        end
      end
      if (run_fire) begin
        moved_slot_q[RetirePort] <= run_slot;
        moved_seq_q[RetirePort]  <= run_end;
      end

      // retired runs of one bag arrive in order, so a run that follows the
      // waiting one is merged into it
      for (int slot = 0; slot < Slots; slot++) begin
        if (retire_hit[slot] && ordered_q[slot]) begin
          if (run_valid_q[slot] && !run_grant[slot]) begin
            run_end_q[slot] <= retire_end;
          end else begin
            run_valid_q[slot] <= 1'b1;
            run_start_q[slot] <= retire.seq;
            run_end_q[slot]   <= retire_end;
          end
        end
      end

      if (open_valid) begin
        ordered_q[open_slot]     <= open_ordered;
        head_q[open_slot]        <= '0;
        head_window_q[open_slot] <= 1'b0;
        run_valid_q[open_slot]   <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // sequence numbers wrap in a gradient segment, so order is taken modulo 2^SeqWidth
  function automatic logic seq_behind(input seq_t seq, input seq_t reference);
    seq_t distance;
    distance = seq - reference;
    return distance[SeqWidth-1];
  endfunction

  mrb_pool_head_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && ordered_q[row_slot] |-> row_seq == head_q[row_slot]);
  mrb_pool_head_one_move :
  assert property (@(posedge clk) disable iff (!rst_n) !(row_end && run_fire && run_slot == row_slot));
  mrb_pool_run_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_fire && ordered_q[retire.slot] |-> !seq_behind(
      retire.seq, head_q[retire.slot]
  ));
  mrb_pool_open_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid |-> !(moved_q[RowEndPort] && moved_slot_q[RowEndPort] == open_slot) &&
      !(moved_q[RetirePort] && moved_slot_q[RetirePort] == open_slot));
  mrb_pool_head_forward :
  assert property (@(posedge clk) disable iff (!rst_n) head_send |-> ordered_q[head_send_slot]);
  mrb_pool_settling_moved :
  assert property (@(posedge clk) disable iff (!rst_n)
      moved_slots_q == ((moved_q[RowEndPort] ? Slots'(1) << moved_slot_q[RowEndPort] : '0) |
      (moved_q[RetirePort] ? Slots'(1) << moved_slot_q[RetirePort] : '0)));
`endif

endmodule

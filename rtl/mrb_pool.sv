module mrb_pool
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic bag_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the queue, job and version fields of a bag are for mrb_out
    input bag_ctx_t bag,
    // verilator lint_on UNUSEDSIGNAL
    input logic retire_valid,
    input row_retire_t retire,
    output logic retire_ready,
    input logic port_valid,
    input pipe_beat_t port_beat,
    output logic port_ready,
    input logic hit_valid,
    input pipe_beat_t hit_beat,
    output logic hit_ready,
    output logic deq_in_valid,
    output deq_in_t deq_in,
    input logic deq_in_ready,
    input logic deq_out_valid,
    input deq_out_t deq_out,
    output logic deq_out_ready,
    output logic delivered_valid,
    output logic delivered_epoch,
    output logic head_valid,
    output head_update_t head,
    output logic window_release_valid,
    output beat_count_t window_release_beats,
    output logic done_valid,
    output bag_done_t done,
    input logic drain_valid,
    input slot_t drain_slot,
    output logic drain_ready,
    output logic acc_valid,
    output acc_beat_t acc,
    input logic acc_ready
);

  localparam int unsigned Slots = Cfg.slots_per_pipe;
  localparam int unsigned HeadPorts = 2;
  localparam int unsigned RowEndPort = 0;
  localparam int unsigned RetirePort = 1;
  localparam int unsigned SlotIndexWidth = Slots > 1 ? $clog2(Slots) : 1;

  typedef logic [SeqWidth:0] rows_t;

  // slot context, written when a bag opens
  pool_mode_e                        mode_q                 [Slots];
  row_fmt_e                          fmt_q                  [Slots];
  dim_t                              dim_q                  [Slots];
  entry_count_t                      expected_q             [Slots];
  beat_count_t                       row_beats_q            [Slots];
  copy_log2_t                        copies_log2_q          [Slots];
  logic         [         Slots-1:0] ordered_q;

  // deterministic order: next position per bag and one retired run waiting for it
  seq_t                              head_q                 [Slots];
  logic         [         Slots-1:0] head_window_q;
  logic         [         Slots-1:0] run_valid_q;
  seq_t                              run_start_q            [Slots];
  seq_t                              run_end_q              [Slots];
  logic         [     HeadPorts-1:0] moved_q;
  slot_t        [     HeadPorts-1:0] moved_slot_q;
  seq_t         [     HeadPorts-1:0] moved_seq_q;
  logic         [     HeadPorts-1:0] moved_found;
  logic                              row_end;
  logic         [         Slots-1:0] run_ready;
  logic                              run_fire;
  slot_t                             run_slot;
  logic         [SlotIndexWidth-1:0] run_index;
  logic                              window_release_valid_q;
  beat_count_t                       window_release_beats_q;
  logic         [         Slots-1:0] head_pending_q;
  logic                              head_send;
  slot_t                             head_send_slot;
  logic         [SlotIndexWidth-1:0] head_send_index;
  logic                              head_valid_q;
  head_update_t                      head_q_out;

  // row accounting
  entry_count_t                      accounted_q            [Slots];
  // only MEAN reads the summed count, and lookup bags stay within 65,535 rows, so the count
  // is kept at the output width and may wrap on a long gradient segment
  rows_t                             counted_q              [Slots];
  logic         [         Slots-1:0] error_q;
  logic         [         Slots-1:0] zero_q;
  logic         [         Slots-1:0] done_pending_q;

  // input, closed until the first cycle after reset
  logic                              active_q;
  logic                              port_push_ready;
  pipe_beat_t                        fifo_beat;
  logic                              fifo_valid;
  logic                              fifo_ready;
  logic         [               1:0] source_request;
  logic         [               1:0] source_grant;
  logic                              source_index;
  logic                              source_valid;
  logic                              source_take;
  pipe_beat_t                        source_beat;

  // sorting stage: straight to the pipe or into the window
  logic                              stage_valid_q;
  pipe_beat_t                        stage_q;
  logic                              stage_ordered;
  logic                              stage_hold;
  logic                              stage_direct;
  logic                              stage_leave;
  logic                              window_write;
  logic                              window_write_ready;
  logic                              window_valid;
  pipe_beat_t                        window_beat;

  // pipe input: direct beats and window drains
  logic         [               1:0] pipe_request;
  logic         [               1:0] pipe_grant;
  logic                              pipe_index;
  logic                              pipe_valid;
  logic                              take;
  // whether a beat came from the cache does not change how it is summed
  // verilator lint_off UNUSEDSIGNAL
  pipe_beat_t                        taken;
  // verilator lint_on UNUSEDSIGNAL
  logic                              deq_in_valid_q;
  deq_in_t                           deq_in_q;
  logic                              delivered_valid_q;
  logic                              delivered_epoch_q;

  logic                              retire_fire;

  // accumulator side
  logic                              row_done_valid;
  slot_t                             row_done_slot;
  logic                              drain_take;
  logic                              acc_drain_ready;

  // done output
  logic                              done_valid_q;
  bag_done_t                         done_q;
  logic                              done_pick_valid;
  slot_t                             done_pick;
  logic         [         Slots-1:0] done_ready;
  logic         [SlotIndexWidth-1:0] done_index;

  mrb_pool_in_fifo #(
      .T    (pipe_beat_t),
      .Depth(Cfg.input_fifo_beats)
  ) u_in_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (port_beat),
      .push_valid(port_valid && active_q),
      .push_ready(port_push_ready),
      .pop_data  (fifo_beat),
      .pop_valid (fifo_valid),
      .pop_ready (fifo_ready),
      .count     ()
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  assign port_ready = port_push_ready && active_q;

  // port and cache beats share the sorting stage
  assign source_request = {hit_valid && active_q, fifo_valid};
  assign source_take = source_valid && (!stage_valid_q || stage_leave);
  assign fifo_ready = source_take && source_grant[0];
  assign hit_ready = source_take && source_grant[1];
  assign source_beat = source_index ? hit_beat : fifo_beat;

  mrb_rr_arb #(
      .Width(2)
  ) u_source_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_request),
      .advance    (source_take),
      .grant      (source_grant),
      .grant_index(source_index),
      .grant_valid(source_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else if (source_take) begin
      stage_valid_q <= 1'b1;
    end else if (stage_leave) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (source_take) stage_q <= source_beat;
  end

  // A beat waits one cycle while its own bag's head moves, because the window
  // reports whether the new head row is stored only in the cycle after.
  assign stage_ordered = ordered_q[stage_q.slot];
  assign stage_hold = stage_ordered &&
      ((moved_q[RowEndPort] && moved_slot_q[RowEndPort] == stage_q.slot) ||
       (moved_q[RetirePort] && moved_slot_q[RetirePort] == stage_q.slot));
  assign stage_direct = !stage_ordered || !stage_q.reserved ||
      (stage_q.seq == head_q[stage_q.slot] && !head_window_q[stage_q.slot]);
  assign window_write = stage_valid_q && !stage_hold && !stage_direct;
  assign stage_leave = (window_write && window_write_ready) || (take && pipe_grant[0]);

  mrb_pool_window #(
      .Cfg(Cfg)
  ) u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_valid    (window_write),
      .write_beat     (stage_q),
      .write_row_beats(row_beats_q[stage_q.slot]),
      .write_ready    (window_write_ready),
      .head_valid     (moved_q),
      .head_slot      (moved_slot_q),
      .head_seq       (moved_seq_q),
      .head_found     (moved_found),
      .out_valid      (window_valid),
      .out_beat       (window_beat),
      .out_ready      (take && pipe_grant[1])
  );

  // direct beats and window drains share the dequantizer input
  assign pipe_request = {window_valid, stage_valid_q && !stage_hold && stage_direct};
  assign take = pipe_valid && (!deq_in_valid_q || deq_in_ready);
  assign taken = pipe_index ? window_beat : stage_q;

  mrb_rr_arb #(
      .Width(2)
  ) u_pipe_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (pipe_request),
      .advance    (take),
      .grant      (pipe_grant),
      .grant_index(pipe_index),
      .grant_valid(pipe_valid)
  );

  function automatic elem_idx_t beat_first_elem(input row_fmt_e fmt, input beat_idx_t beat);
    case (fmt)
      FmtFp32: return elem_idx_t'({beat, 4'b0000});
      FmtBf16, FmtFp16: return elem_idx_t'({beat, 5'b00000});
      FmtInt8: return elem_idx_t'({beat, 6'b000000});
      default: return elem_idx_t'({beat, 7'b0000000});
    endcase
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_in_valid_q    <= 1'b0;
      delivered_valid_q <= 1'b0;
      delivered_epoch_q <= 1'b0;
    end else begin
      if (take) deq_in_valid_q <= 1'b1;
      else if (deq_in_ready) deq_in_valid_q <= 1'b0;
      delivered_valid_q <= source_take && source_beat.last;
      if (source_take && source_beat.last) delivered_epoch_q <= source_beat.epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      deq_in_q.slot       <= taken.slot;
      deq_in_q.seq        <= taken.seq;
      deq_in_q.last       <= taken.last;
      deq_in_q.error      <= taken.error;
      deq_in_q.fmt        <= fmt_q[taken.slot];
      deq_in_q.first_elem <= beat_first_elem(fmt_q[taken.slot], taken.beat);
      deq_in_q.weight     <= taken.weight;
      deq_in_q.scale      <= taken.scale;
      deq_in_q.bias       <= taken.bias;
      deq_in_q.data       <= taken.data;
    end
  end

  assign deq_in_valid = deq_in_valid_q;
  assign deq_in = deq_in_q;
  assign delivered_valid = delivered_valid_q;
  assign delivered_epoch = delivered_epoch_q;

  // a reserved row returns its space when its last beat enters the pipe,
  // whether it passed through the window or became the head first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_release_valid_q <= 1'b0;
      window_release_beats_q <= '0;
    end else begin
      window_release_valid_q <= row_end && taken.reserved;
      if (row_end) window_release_beats_q <= row_beats_q[taken.slot];
    end
  end

  // Head updates go out one a cycle with the slot's current head, so a late
  // update never moves the fetch side's head backwards. A bag's done waits
  // until its head has settled and been sent, so no update reaches a slot
  // after it is reused.
  mrb_prio_enc #(
      .Width(Slots)
  ) u_head_pick (
      .request    (head_pending_q),
      .grant      (),
      .grant_index(head_send_index),
      .grant_valid(head_send),
      .above      ()
  );

  assign head_send_slot = slot_t'(head_send_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_pending_q <= '0;
      head_valid_q   <= 1'b0;
      head_q_out     <= '0;
    end else begin
      head_valid_q <= head_send;
      if (head_send) begin
        head_q_out.slot <= head_send_slot;
        head_q_out.seq <= head_q[head_send_slot];
        head_pending_q[head_send_slot] <= 1'b0;
      end
      for (int port = 0; port < HeadPorts; port++) begin
        if (moved_q[port]) head_pending_q[moved_slot_q[port]] <= 1'b1;
      end
    end
  end

  assign head_valid = head_valid_q;
  assign head = head_q_out;

  assign window_release_valid = window_release_valid_q;
  assign window_release_beats = window_release_beats_q;

  // Arrival-order rows spread over the slot's unused groups, up to four copies
  // for rows of at most two groups. Index order keeps one copy, because its
  // sum must follow the model add for add.
  function automatic copy_log2_t bag_copies_log2(input order_e order, input dim_t dim);
    if (order == OrderDeterministic || dim > dim_t'(256)) return copy_log2_t'(0);
    if (dim > dim_t'(128)) return copy_log2_t'(1);
    return copy_log2_t'(2);
  endfunction

  // slot context
  always_ff @(posedge clk) begin
    if (bag_valid) begin
      mode_q[bag.slot]        <= bag.pool;
      fmt_q[bag.slot]         <= bag.fmt;
      dim_q[bag.slot]         <= bag.dim;
      expected_q[bag.slot]    <= bag.rows;
      row_beats_q[bag.slot]   <= row_data_beats(bag.fmt, bag.dim);
      copies_log2_q[bag.slot] <= bag_copies_log2(bag.order, bag.dim);
    end
  end

  // head moves: a row end, or a retired run that the head has reached
  assign row_end = take && ordered_q[taken.slot] && taken.last;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      run_ready[slot] = run_valid_q[slot] && run_start_q[slot] == head_q[slot];
    end
  end

  mrb_prio_enc #(
      .Width(Slots)
  ) u_run_pick (
      .request    (run_ready),
      .grant      (),
      .grant_index(run_index),
      .grant_valid(run_fire),
      .above      ()
  );

  assign run_slot = slot_t'(run_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordered_q     <= '0;
      head_window_q <= '0;
      run_valid_q   <= '0;
      moved_q       <= '0;
      moved_slot_q  <= '0;
      moved_seq_q   <= '0;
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
        head_q[taken.slot] <= taken.seq + 1'b1;
        head_window_q[taken.slot] <= 1'b0;
        moved_slot_q[RowEndPort] <= taken.slot;
        moved_seq_q[RowEndPort] <= taken.seq + 1'b1;
      end

      moved_q[RetirePort] <= run_fire;
      if (run_fire) begin
        head_q[run_slot] <= run_end_q[run_slot];
        run_valid_q[run_slot] <= 1'b0;
        moved_slot_q[RetirePort] <= run_slot;
        moved_seq_q[RetirePort] <= run_end_q[run_slot];
      end

      // retired runs of one bag arrive in order, so a run that follows the
      // waiting one is merged into it
      if (retire_fire && ordered_q[retire.slot]) begin
        if (run_valid_q[retire.slot] && !(run_fire && run_slot == retire.slot)) begin
          run_end_q[retire.slot] <= retire.seq + seq_t'(retire.count);
        end else begin
          run_valid_q[retire.slot] <= 1'b1;
          run_start_q[retire.slot] <= retire.seq;
          run_end_q[retire.slot]   <= retire.seq + seq_t'(retire.count);
        end
      end

      if (bag_valid) begin
        ordered_q[bag.slot]     <= bag.order == OrderDeterministic;
        head_q[bag.slot]        <= '0;
        head_window_q[bag.slot] <= 1'b0;
        run_valid_q[bag.slot]   <= 1'b0;
      end
    end
  end

  // rows are accounted when their last beat is written, and retired rows at once
  assign retire_ready = active_q && !(ordered_q[retire.slot] && run_valid_q[retire.slot] &&
                                      run_end_q[retire.slot] != retire.seq);
  assign retire_fire = retire_valid && retire_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < Slots; slot++) begin
        accounted_q[slot] <= '0;
        counted_q[slot]   <= '0;
      end
      error_q        <= '0;
      zero_q         <= '0;
      done_pending_q <= '0;
    end else begin
      if (bag_valid) begin
        accounted_q[bag.slot]    <= '0;
        counted_q[bag.slot]      <= '0;
        error_q[bag.slot]        <= 1'b0;
        zero_q[bag.slot]         <= 1'b0;
        done_pending_q[bag.slot] <= bag.rows == '0;
      end

      if (source_take && source_beat.error) error_q[source_beat.slot] <= 1'b1;

      if (row_done_valid && retire_fire && retire.slot == row_done_slot) begin
        accounted_q[row_done_slot] <= accounted_q[row_done_slot] + 1'b1 + retire.count;
        counted_q[row_done_slot] <= counted_q[row_done_slot] + 1'b1 +
            (retire.kind == RetireZero ? rows_t'(retire.count) : '0);
        if (accounted_q[row_done_slot] + 1'b1 + retire.count == expected_q[row_done_slot]) begin
          done_pending_q[row_done_slot] <= 1'b1;
        end
      end else begin
        if (row_done_valid) begin
          accounted_q[row_done_slot] <= accounted_q[row_done_slot] + 1'b1;
          counted_q[row_done_slot]   <= counted_q[row_done_slot] + 1'b1;
          if (accounted_q[row_done_slot] + 1'b1 == expected_q[row_done_slot]) begin
            done_pending_q[row_done_slot] <= 1'b1;
          end
        end
        if (retire_fire) begin
          accounted_q[retire.slot] <= accounted_q[retire.slot] + retire.count;
          if (retire.kind == RetireZero) begin
            counted_q[retire.slot] <= counted_q[retire.slot] + rows_t'(retire.count);
          end
          if (accounted_q[retire.slot] + retire.count == expected_q[retire.slot]) begin
            done_pending_q[retire.slot] <= 1'b1;
          end
        end
      end

      if (retire_fire && retire.kind == RetireZero) zero_q[retire.slot] <= 1'b1;
      if (retire_fire && retire.kind == RetirePoison) error_q[retire.slot] <= 1'b1;

      if (done_pick_valid) done_pending_q[done_pick] <= 1'b0;
    end
  end

  // one done pulse a cycle, lowest slot first
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      done_ready[slot] = done_pending_q[slot] && !head_pending_q[slot] && !run_valid_q[slot] &&
          !(moved_q[RowEndPort] && moved_slot_q[RowEndPort] == slot_t'(slot)) &&
          !(moved_q[RetirePort] && moved_slot_q[RetirePort] == slot_t'(slot));
    end
  end

  mrb_prio_enc #(
      .Width(Slots)
  ) u_done_pick (
      .request    (done_ready),
      .grant      (),
      .grant_index(done_index),
      .grant_valid(done_pick_valid),
      .above      ()
  );

  assign done_pick = slot_t'(done_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      done_valid_q <= done_pick_valid;
      if (done_pick_valid) begin
        done_q.slot  <= done_pick;
        done_q.rows  <= counted_q[done_pick];
        done_q.error <= error_q[done_pick];
      end
    end
  end

  assign done_valid = done_valid_q;
  assign done = done_q;

  assign drain_take = drain_valid && drain_ready;
  assign drain_ready = acc_drain_ready && active_q;

  mrb_pool_acc #(
      .Cfg(Cfg)
  ) u_acc (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (deq_out_valid),
      .in               (deq_out),
      .in_mode          (mode_q[deq_out.slot]),
      .in_dim           (dim_q[deq_out.slot]),
      .in_copies_log2   (copies_log2_q[deq_out.slot]),
      .in_ready         (deq_out_ready),
      .open_valid       (bag_valid),
      .open_slot        (bag.slot),
      .row_done_valid   (row_done_valid),
      .row_done_slot    (row_done_slot),
      .drain_valid      (drain_valid && active_q),
      .drain_slot       (drain_slot),
      .drain_mode       (mode_q[drain_slot]),
      .drain_dim        (dim_q[drain_slot]),
      .drain_zero       (zero_q[drain_slot]),
      .drain_copies_log2(copies_log2_q[drain_slot]),
      .drain_ready      (acc_drain_ready),
      .acc_valid        (acc_valid),
      .acc              (acc),
      .acc_ready        (acc_ready)
  );

`ifndef SYNTHESIS
  // sequence numbers wrap in a gradient segment, so order is taken modulo 2^SeqWidth
  function automatic logic seq_behind(input seq_t seq, input seq_t reference);
    seq_t distance;
    distance = seq - reference;
    return distance[SeqWidth-1];
  endfunction

  logic [Slots-1:0] open_q;
  logic [Slots-1:0] finished_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= '0;
      finished_q <= '0;
    end else begin
      if (drain_take) open_q[drain_slot] <= 1'b0;
      if (done_pick_valid) finished_q[done_pick] <= 1'b1;
      if (bag_valid) begin
        open_q[bag.slot]     <= 1'b1;
        finished_q[bag.slot] <= 1'b0;
      end
    end
  end

  mrb_pool_bag_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) bag_valid |-> !open_q[bag.slot]);
  mrb_pool_beat_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      source_take |-> open_q[source_beat.slot] && !finished_q[source_beat.slot]);
  mrb_pool_head_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && ordered_q[taken.slot] |-> taken.seq == head_q[taken.slot]);
  mrb_pool_head_one_move :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(row_end && run_fire && run_slot == taken.slot));
  mrb_pool_run_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_fire && ordered_q[retire.slot] |-> !seq_behind(
      retire.seq, head_q[retire.slot]
  ));
  mrb_pool_open_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      bag_valid |-> !(moved_q[RowEndPort] && moved_slot_q[RowEndPort] == bag.slot) &&
      !(moved_q[RetirePort] && moved_slot_q[RetirePort] == bag.slot));
  mrb_pool_unreserved_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid_q && stage_ordered && !stage_q.reserved && !stage_hold |->
      stage_q.seq == head_q[stage_q.slot] && !head_window_q[stage_q.slot]);
  mrb_pool_head_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_send |-> ordered_q[head_send_slot] && open_q[head_send_slot]);
  mrb_pool_window_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) window_write |-> stage_ordered);
  mrb_pool_stage_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid_q && !stage_leave |=> stage_valid_q && $stable(
      stage_q
  ));
  mrb_pool_retire_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_fire |-> open_q[retire.slot] && !finished_q[retire.slot]);
  mrb_pool_drain_finished :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_take |-> finished_q[drain_slot] && !done_pending_q[drain_slot]);
  mrb_pool_no_overcount :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_done_valid |-> accounted_q[row_done_slot] < expected_q[row_done_slot]);
  mrb_pool_port_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_valid && !port_ready |=> port_valid && $stable(
      port_beat
  ));
  mrb_pool_hit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_valid && !hit_ready |=> hit_valid && $stable(
      hit_beat
  ));
  mrb_pool_deq_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_in_valid && !deq_in_ready |=> deq_in_valid && $stable(
      deq_in
  ));
  mrb_pool_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !$isunknown(done));
`endif

endmodule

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

  // slot context, written when a bag opens
  pool_mode_e                  mode_q                 [Slots];
  row_fmt_e                    fmt_q                  [Slots];
  dim_t                        dim_q                  [Slots];
  beat_count_t                 row_beats_q            [Slots];
  copy_log2_t                  copies_log2_q          [Slots];

  // deterministic order
  logic        [HeadPorts-1:0] moved_valid;
  slot_t       [HeadPorts-1:0] moved_slot;
  seq_t        [HeadPorts-1:0] moved_seq;
  logic        [HeadPorts-1:0] moved_found;
  logic                        row_end;
  logic        [    Slots-1:0] settling;
  logic                        window_release_valid_q;
  beat_count_t                 window_release_beats_q;

  // row accounting
  logic        [    Slots-1:0] zero;
  // verilator lint_off UNUSEDSIGNAL
  // the done flags are read only by assertions
  logic        [    Slots-1:0] pending;
  // verilator lint_on UNUSEDSIGNAL

  // input, closed until the first cycle after reset
  logic                        active_q;
  logic                        port_push_ready;
  pipe_beat_t                  fifo_beat;
  logic                        fifo_valid;
  logic                        fifo_ready;
  logic        [          1:0] source_request;
  logic        [          1:0] source_grant;
  logic                        source_index;
  logic                        source_valid;
  logic                        source_take;
  pipe_beat_t                  source_beat;

  // sorting stage: straight to the pipe or into the window
  logic                        stage_valid_q;
  pipe_beat_t                  stage_q;
  logic                        stage_ordered;
  logic                        stage_hold;
  logic                        stage_head;
  logic                        stage_direct;
  logic                        stage_leave;
  logic                        window_write;
  logic                        window_write_ready;
  logic                        window_valid;
  pipe_beat_t                  window_beat;

  // pipe input: direct beats and window drains
  logic        [          1:0] pipe_request;
  logic        [          1:0] pipe_grant;
  logic                        pipe_index;
  logic                        pipe_valid;
  logic                        take;
  // whether a beat came from the cache does not change how it is summed
  // verilator lint_off UNUSEDSIGNAL
  pipe_beat_t                  taken;
  // verilator lint_on UNUSEDSIGNAL
  logic                        deq_in_valid_q;
  deq_in_t                     deq_in_q;
  logic                        delivered_valid_q;
  logic                        delivered_epoch_q;

  // retire record
  logic                        retire_fire;
  logic                        retire_valid_q;
  row_retire_t                 retire_q;
  logic                        retire_take;
  logic                        retire_take_ready;

  // accumulator side
  logic                        row_done_valid;
  slot_t                       row_done_slot;
  logic                        drain_take;
  logic                        acc_drain_ready;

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

  assign stage_direct = !stage_ordered || !stage_q.reserved || stage_head;
  assign window_write = stage_valid_q && !stage_hold && !stage_direct;
  assign stage_leave  = (window_write && window_write_ready) || (take && pipe_grant[0]);

  mrb_pool_window #(
      .Cfg(Cfg)
  ) u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_valid    (window_write),
      .write_beat     (stage_q),
      .write_row_beats(row_beats_q[stage_q.slot]),
      .write_ready    (window_write_ready),
      .head_valid     (moved_valid),
      .head_slot      (moved_slot),
      .head_seq       (moved_seq),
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
      row_beats_q[bag.slot]   <= row_data_beats(bag.fmt, bag.dim);
      copies_log2_q[bag.slot] <= bag_copies_log2(bag.order, bag.dim);
    end
  end

  mrb_pool_head #(
      .Cfg(Cfg)
  ) u_head (
      .clk          (clk),
      .rst_n        (rst_n),
      .open_valid   (bag_valid),
      .open_slot    (bag.slot),
      .open_ordered (bag.order == OrderDeterministic),
      .row_valid    (take),
      .row_slot     (taken.slot),
      .row_seq      (taken.seq),
      .row_last     (taken.last),
      .row_end      (row_end),
      .accept       (active_q),
      .retire_valid (retire_valid_q),
      .retire       (retire_q),
      .retire_ready (retire_take_ready),
      .stage_slot   (stage_q.slot),
      .stage_seq    (stage_q.seq),
      .stage_ordered(stage_ordered),
      .stage_hold   (stage_hold),
      .stage_head   (stage_head),
      .moved_valid  (moved_valid),
      .moved_slot   (moved_slot),
      .moved_seq    (moved_seq),
      .moved_found  (moved_found),
      .settling     (settling),
      .head_valid   (head_valid),
      .head         (head)
  );

  // A retire is held in a record for a cycle before the heads and the row
  // counts take it, so retire_ready comes from flops alone.
  assign retire_take  = retire_valid_q && retire_take_ready;
  assign retire_ready = active_q && (!retire_valid_q || retire_take);
  assign retire_fire  = retire_valid && retire_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q <= 1'b0;
      retire_q       <= '0;
    end else begin
      if (retire_ready) retire_valid_q <= retire_valid;
      if (retire_fire) retire_q <= retire;
    end
  end

  // rows are accounted when their last beat is written, and retired rows at once
  mrb_pool_rows #(
      .Cfg(Cfg)
  ) u_rows (
      .clk           (clk),
      .rst_n         (rst_n),
      .open_valid    (bag_valid),
      .open_slot     (bag.slot),
      .open_rows     (bag.rows),
      .open_error    (bag.poisoned),
      .row_done_valid(row_done_valid),
      .row_done_slot (row_done_slot),
      .retire_valid  (retire_take),
      .retire        (retire_q),
      .error_valid   (source_take && source_beat.error),
      .error_slot    (source_beat.slot),
      .settling      (settling),
      .zero          (zero),
      .pending       (pending),
      .done_valid    (done_valid),
      .done          (done)
  );

  assign drain_take  = drain_valid && drain_ready;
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
      .drain_zero       (zero[drain_slot]),
      .drain_copies_log2(copies_log2_q[drain_slot]),
      .drain_ready      (acc_drain_ready),
      .acc_valid        (acc_valid),
      .acc              (acc),
      .acc_ready        (acc_ready)
  );

`ifndef SYNTHESIS
  logic [Slots-1:0] open_q;
  logic [Slots-1:0] finished_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= '0;
      finished_q <= '0;
    end else begin
      if (drain_take) open_q[drain_slot] <= 1'b0;
      if (done_valid) finished_q[done.slot] <= 1'b1;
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
  mrb_pool_unreserved_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid_q && stage_ordered && !stage_q.reserved && !stage_hold |-> stage_head);
  mrb_pool_head_open :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> open_q[head.slot]);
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
  mrb_pool_retire_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid_q && !retire_take |=> retire_valid_q && $stable(
      retire_q
  ));
  mrb_pool_retire_taken_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_take |-> open_q[retire_q.slot] && !finished_q[retire_q.slot]);
  mrb_pool_drain_finished :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_take |-> finished_q[drain_slot] && !pending[drain_slot]);
  mrb_pool_row_done_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_done_valid |-> open_q[row_done_slot] && !finished_q[row_done_slot]);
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
`endif

endmodule

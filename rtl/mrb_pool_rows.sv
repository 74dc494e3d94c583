module mrb_pool_rows
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    localparam int unsigned Slots = Cfg.slots_per_pipe
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     open_valid,
    input  slot_t                    open_slot,
    input  entry_count_t             open_rows,
    input  logic                     open_error,
    input  logic                     row_done_valid,
    input  slot_t                    row_done_slot,
    input  logic                     retire_valid,
    // verilator lint_off UNUSEDSIGNAL
    // rows are counted whatever their position
    input  row_retire_t              retire,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     error_valid,
    input  slot_t                    error_slot,
    input  logic         [Slots-1:0] settling,
    output logic         [Slots-1:0] zero,
    output logic         [Slots-1:0] pending,
    output logic                     done_valid,
    output bag_done_t                done
);

  localparam int unsigned GroupSlots = 16;
  localparam int unsigned Groups = (Slots + GroupSlots - 1) / GroupSlots;
  localparam int unsigned SlotIndexWidth = Slots > 1 ? $clog2(Slots) : 1;

  typedef logic [SeqWidth:0] rows_t;

  logic         [         Slots-1:0] open_hit;
  logic         [         Slots-1:0] retire_hit;
  logic         [         Slots-1:0] error_hit;
  logic         [         Slots-1:0] row_hit;

  // registered events
  logic         [         Slots-1:0] row_hit_q;
  logic         [         Slots-1:0] retire_hit_q;
  entry_count_t                      retire_amount_q [Groups];
  rows_t                             zero_amount_q   [Groups];

  // per-slot counts
  entry_count_t                      left_q          [ Slots];
  // only MEAN reads the summed count, and lookup bags stay within 65,535 rows, so the count
  // is kept at the output width and may wrap on a long gradient segment
  rows_t                             counted_q       [ Slots];
  entry_count_t                      left_next       [ Slots];
  rows_t                             counted_next    [ Slots];
  logic         [         Slots-1:0] finish;
  logic         [         Slots-1:0] pending_q;
  logic         [         Slots-1:0] error_q;
  logic         [         Slots-1:0] zero_q;

  // done pick
  logic         [         Slots-1:0] done_ready;
  logic         [         Slots-1:0] done_grant;
  logic         [SlotIndexWidth-1:0] done_index;
  logic                              done_pick_valid;
  rows_t                             done_rows;
  logic                              done_error;
  logic                              done_valid_q;
  bag_done_t                         done_q;

  mrb_pool_decode #(
      .Slots(Slots)
  ) u_open_decode (
      .valid(open_valid),
      .slot (open_slot),
      .hit  (open_hit)
  );

  mrb_pool_decode #(
      .Slots(Slots)
  ) u_row_decode (
      .valid(row_done_valid),
      .slot (row_done_slot),
      .hit  (row_hit)
  );

  mrb_pool_decode #(
      .Slots(Slots)
  ) u_retire_decode (
      .valid(retire_valid),
      .slot (retire.slot),
      .hit  (retire_hit)
  );

  mrb_pool_decode #(
      .Slots(Slots)
  ) u_error_decode (
      .valid(error_valid),
      .slot (error_slot),
      .hit  (error_hit)
  );

  // A row end and a retire are counted one cycle after they arrive, from a
  // one-hot slot vector and a retire count copied per group of slots.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_hit_q    <= '0;
      retire_hit_q <= '0;
      for (int group = 0; group < Groups; group++) begin
        retire_amount_q[group] <= '0;
        zero_amount_q[group]   <= '0;
      end
    end else begin
      row_hit_q    <= row_hit;
      retire_hit_q <= retire_hit;
      for (int group = 0; group < Groups; group++) begin
        retire_amount_q[group] <= '0;
        zero_amount_q[group]   <= '0;
        if (retire_valid && 32'(retire.slot) >> $clog2(GroupSlots) == group) begin
          retire_amount_q[group] <= retire.count;
          if (retire.kind == RetireZero) zero_amount_q[group] <= rows_t'(retire.count);
        end
      end
    end
  end

  // Each slot subtracts its retire count and its row end in one adder, the
  // row end as the carry in. A slot with no event adds all ones and a carry,
  // which leaves its count as it was.
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      entry_count_t                     amount;
      rows_t                            zero_amount;
      // verilator lint_off UNUSEDSIGNAL
      // the lowest bit only carries the row end in
      logic         [EntryCountWidth:0] left_sum;
      logic         [     SeqWidth+1:0] counted_sum;
      // verilator lint_on UNUSEDSIGNAL
      amount = retire_hit_q[slot] ? retire_amount_q[slot/GroupSlots] : '0;
      zero_amount = retire_hit_q[slot] ? zero_amount_q[slot/GroupSlots] : '0;
      left_sum = {left_q[slot], 1'b1} + {~amount, !row_hit_q[slot]};
      counted_sum = {counted_q[slot], row_hit_q[slot]} + {zero_amount, row_hit_q[slot]};
      left_next[slot] = left_sum[EntryCountWidth:1];
      counted_next[slot] = counted_sum[SeqWidth+1:1];
      finish[slot] = (row_hit_q[slot] || retire_hit_q[slot]) && left_next[slot] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < Slots; slot++) begin
        left_q[slot]    <= '0;
        counted_q[slot] <= '0;
      end
      pending_q <= '0;
      error_q   <= '0;
      zero_q    <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (open_hit[slot]) begin
          left_q[slot]    <= open_rows;
          counted_q[slot] <= '0;
          pending_q[slot] <= open_rows == '0;
          error_q[slot]   <= open_error;
          zero_q[slot]    <= 1'b0;
        end else begin
          left_q[slot]    <= left_next[slot];
          counted_q[slot] <= counted_next[slot];
          if (finish[slot]) pending_q[slot] <= 1'b1;
          if (done_grant[slot]) pending_q[slot] <= 1'b0;
          if (error_hit[slot]) error_q[slot] <= 1'b1;
          if (retire_hit[slot] && retire.kind == RetirePoison) error_q[slot] <= 1'b1;
          if (retire_hit[slot] && retire.kind == RetireZero) zero_q[slot] <= 1'b1;
        end
      end
    end
  end

  assign zero    = zero_q;
  assign pending = pending_q;

  // one done pulse a cycle, lowest slot first
  assign done_ready = pending_q & ~settling;

  mrb_prio_enc #(
      .Width(Slots)
  ) u_done_pick (
      .request    (done_ready),
      .grant      (done_grant),
      .grant_index(done_index),
      .grant_valid(done_pick_valid),
      .above      ()
  );

  always_comb begin
    done_rows  = '0;
    done_error = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      done_rows  = done_rows | (done_grant[slot] ? counted_q[slot] : '0);
      done_error = done_error | (done_grant[slot] && error_q[slot]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      done_valid_q <= done_pick_valid;
      if (done_pick_valid) begin
        done_q.slot  <= slot_t'(done_index);
        done_q.rows  <= done_rows;
        done_q.error <= done_error;
      end
    end
  end

  assign done_valid = done_valid_q;
  assign done = done_q;

`ifndef SYNTHESIS
  logic [Slots-1:0] overcount;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      overcount[slot] = 37'(left_q[slot]) <
          37'(row_hit_q[slot]) + 37'(retire_hit_q[slot] ? retire_amount_q[slot/GroupSlots] : '0);
    end
  end

  mrb_pool_rows_no_overcount :
  assert property (@(posedge clk) disable iff (!rst_n) overcount == '0);
  mrb_pool_rows_open_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid |-> !row_hit_q[open_slot] && !retire_hit_q[open_slot] && !pending_q[open_slot]);
  mrb_pool_rows_retire_settled :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> !pending_q[retire.slot]);
  mrb_pool_rows_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !$isunknown(done));
`endif

endmodule

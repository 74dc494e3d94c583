// Samples the reorder window's sharing in one pipe over the measuring window of the memory
// model and prints the averages when the window closes. MRB_TB_TOP names the testbench module.
module mrb_window_monitor
  import mrb_pkg::*;
  import mrb_fetch_pkg::*;
#(
    parameter int unsigned Slots = 64,
    parameter int unsigned Rows = 64,
    parameter int unsigned RowCreditWidth = 7,
    parameter int unsigned SlotIndexWidth = 6
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              init_valid,
    input slot_t                             init_slot,
    input logic                              pick_fire,
    input logic         [SlotIndexWidth-1:0] pick_index,
    input logic         [         Slots-1:0] reserve,
    input logic         [         Slots-1:0] determ,
    input logic         [         Slots-1:0] live,
    input logic         [         Slots-1:0] issuable,
    input logic         [         Slots-1:0] requesting,
    input row_count_t   [         Slots-1:0] seq,
    input seq_t         [         Slots-1:0] head,
    input logic         [RowCreditWidth-1:0] row_credit,
    input logic                              head_valid,
    input head_update_t                      head_update
);

  // reserved rows of each slot that its head has not passed yet
  row_count_t held_rows[Slots][$];

  bit measuring_q;
  longint unsigned cycles;
  longint unsigned sum_entries;
  longint unsigned sum_held;
  longint unsigned sum_max_held;
  longint unsigned sum_holders;
  longint unsigned sum_top3;
  longint unsigned sum_heads;
  longint unsigned sum_plain_heads;
  longint unsigned sum_live;
  longint unsigned sum_issuable;
  longint unsigned sum_blocked;
  longint unsigned sum_full;
  longint unsigned early_heads;
  longint unsigned early_heads_window;
  int unsigned port;

  initial begin
    string name = $sformatf("%m");
    port = 0;
    for (int i = 0; i < name.len(); i++) begin
      if (name.substr(i, i + 7) == "g_pipe[1") port = 1;
    end
  end

  // head updates that move onto a reserved row
  always @(posedge clk) begin
    if (rst_n && head_valid && determ[head_update.slot]) begin
      automatic int s = int'(head_update.slot);
      if (head_update.seq != head[s] && 32'(head_update.seq) < 32'(seq[s])) begin
        foreach (held_rows[s][i]) begin
          if (held_rows[s][i][SeqWidth-1:0] == head_update.seq) begin
            early_heads++;
            if (`MRB_TB_TOP.mem[port].measuring) early_heads_window++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < Slots; s++) held_rows[s].delete();
    end else begin
      automatic bit measuring = `MRB_TB_TOP.mem[port].measuring;
      for (int s = 0; s < Slots; s++) begin
        while (held_rows[s].size() != 0 && 32'(held_rows[s][0]) < 32'(head[s])) begin
          void'(held_rows[s].pop_front());
        end
      end
      if (pick_fire && reserve[pick_index]) held_rows[pick_index].push_back(seq[pick_index]);
      if (init_valid) held_rows[init_slot].delete();

      if (measuring) begin
        int unsigned held;
        int unsigned max_held;
        int unsigned holders;
        int unsigned top[3];
        int unsigned heads;
        int unsigned plain_heads;
        cycles++;
        sum_entries += Rows - 32'(row_credit);
        if (row_credit == '0) sum_full++;
        held = 0;
        max_held = 0;
        holders = 0;
        top = '{0, 0, 0};
        heads = 0;
        plain_heads = 0;
        for (int s = 0; s < Slots; s++) begin
          automatic int unsigned n = held_rows[s].size();
          automatic bit head_out = determ[s] && seq[s][SeqWidth-1:0] != head[s];
          held += n;
          if (n > max_held) max_held = n;
          if (n != 0) holders++;
          if (n > top[0]) begin
            top[2] = top[1];
            top[1] = top[0];
            top[0] = n;
          end else if (n > top[1]) begin
            top[2] = top[1];
            top[1] = n;
          end else if (n > top[2]) begin
            top[2] = n;
          end
          if (head_out) begin
            heads++;
            if (n == 0 || held_rows[s][0][SeqWidth-1:0] != head[s]) plain_heads++;
          end
          if (determ[s] && live[s]) sum_live++;
          if (determ[s] && issuable[s]) sum_issuable++;
          if (determ[s] && issuable[s] && !requesting[s]) sum_blocked++;
        end
        sum_held += held;
        sum_max_held += max_held;
        sum_holders += holders;
        sum_top3 += top[0] + top[1] + top[2];
        sum_heads += heads;
        sum_plain_heads += plain_heads;
      end else if (measuring_q && cycles != 0) begin
        $display(
            "window monitor port%0d: %0d cycles, entries reserved %0.1f of %0d (full %0.0f%% of cycles), held by %0.1f slots, most by one slot %0.1f, by the top three %0.1f",
            port, cycles, real'(sum_entries) / cycles, Rows, 100.0 * sum_full / cycles,
            real'(sum_holders) / cycles, real'(sum_max_held) / cycles, real'(sum_top3) / cycles);
        $display(
            "window monitor port%0d: heads in flight %0.1f (%0.1f without an entry), rows in flight %0.1f, deterministic bags with rows to issue %0.1f, with an issuable row %0.1f, of them waiting on the window %0.1f, head updates onto a reserved row %0d (%0d while measuring)",
            port, real'(sum_heads) / cycles, real'(sum_plain_heads) / cycles,
            real'(sum_held + sum_plain_heads) / cycles, real'(sum_live) / cycles,
            real'(sum_issuable) / cycles, real'(sum_blocked) / cycles, early_heads,
            early_heads_window);
      end
      measuring_q <= measuring;
    end
  end

endmodule

// the monitor reads signals inside the unit, which its netlist in make gates-top does not have
`ifndef MRB_NETLIST_mrb_fetch_slots
bind mrb_fetch_slots mrb_window_monitor #(
    .Slots         (Slots),
    .Rows          (Cfg.window_rows),
    .RowCreditWidth(RowCreditWidth),
    .SlotIndexWidth(SlotIndexWidth)
) u_window_monitor (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_valid (init_valid),
    .init_slot  (init.slot),
    .pick_fire  (pick_fire),
    .pick_index (pick_index),
    .reserve    (reserve),
    .determ     (determ_q),
    .live       (live),
    .issuable   (issuable),
    .requesting (row_request),
    .seq        (seq_q),
    .head       (head_q),
    .row_credit (row_credit_q),
    .head_valid (head_valid),
    .head_update(head)
);
`endif

module mrb_pool_acc
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_valid,
    input  deq_out_t   in,
    input  pool_mode_e in_mode,
    input  dim_t       in_dim,
    input  copy_log2_t in_copies_log2,
    output logic       in_ready,
    input  logic       open_valid,
    input  slot_t      open_slot,
    output logic       row_done_valid,
    output slot_t      row_done_slot,
    input  logic       drain_valid,
    input  slot_t      drain_slot,
    input  pool_mode_e drain_mode,
    input  dim_t       drain_dim,
    input  logic       drain_zero,
    input  copy_log2_t drain_copies_log2,
    output logic       drain_ready,
    output logic       acc_valid,
    output acc_beat_t  acc,
    input  logic       acc_ready
);

  localparam int unsigned Banks = 4;
  localparam int unsigned BankLanes = 16;
  localparam int unsigned Groups = MaxDim / (Banks * BankLanes);
  localparam int unsigned GroupWidth = $clog2(Groups);
  localparam int unsigned Slots = Cfg.slots_per_pipe;
  localparam int unsigned RamDepth = Slots * Groups;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned FrontStages = FpMulStages + 1;
  localparam int unsigned HazardDistance = 4;
  localparam int unsigned MaxCopies = 1 << $bits(copy_log2_t);
  localparam int unsigned CopyWidth = $clog2(MaxCopies);
  localparam int unsigned FoldLevels = CopyWidth;
  localparam int unsigned DrainFifoDepth = 16;
  localparam fp32_t One = 32'h3f80_0000;
  localparam fp32_t NegZero = 32'h8000_0000;

  typedef logic [BankLanes-1:0][31:0] word_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [Banks-1:0] bank_mask_t;
  typedef logic [CopyWidth-1:0] copy_t;
  typedef logic [$clog2(DrainFifoDepth+1)-1:0] drain_count_t;

  typedef struct packed {
    logic       valid;
    slot_t      slot;
    group_t     group;
    bank_mask_t banks;
    pool_mode_e mode;
    logic       last;
  } op_t;

  typedef struct packed {
    logic       valid;
    slot_t      slot;
    group_t     group;
    bank_mask_t banks;
  } write_t;

  typedef struct packed {
    slot_t      slot;
    pool_mode_e mode;
    dim_t       dim;
    logic       zero;
    copy_log2_t copies_log2;
  } drain_cmd_t;

  // verilator lint_off UNUSEDSIGNAL
  // mode and row end do not take part in the compare
  function automatic logic same_word(input op_t a, input op_t b);
    return a.valid && b.valid && a.slot == b.slot && a.group == b.group && (a.banks & b.banks) != '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [RamAddrWidth-1:0] word_addr(input slot_t slot, input group_t group);
    return RamAddrWidth'({slot, group});
  endfunction

  // copy c of a group sits Groups / copies groups above copy 0
  function automatic group_t copy_group(input group_t group, input copy_t copy,
                                        input copy_log2_t copies_log2);
    group_t offset;
    offset = group_t'(copy) << (GroupWidth - int'(copies_log2));
    return group + offset;
  endfunction

  // front: lane rotation, then the weight multiply
  op_t front_q[FrontStages];
  word_t [Banks-1:0] front_value_q;
  fp32_t front_weight_q;
  word_t [Banks-1:0] product;
  logic front_take;
  logic issue;
  op_t issue_op;
  logic hazard;
  logic drain_bubble;
  op_t in_base;
  logic [MaxCopies-1:0] copy_blocked;
  copy_t in_copy;

  // read-modify-write pipe
  op_t p1_q;
  op_t p2_q;
  op_t add_q[FpAddStages];
  logic [Banks-1:0] p1_first_q;
  logic [Banks-1:0] p2_first_q;
  word_t [Banks-1:0] p1_addend_q;
  word_t [Banks-1:0] p2_addend_q;
  word_t [Banks-1:0] p2_stored_q;
  logic [Banks-1:0] p2_forward_q;
  word_t [Banks-1:0] stored;
  word_t [Banks-1:0] add_a;
  word_t [Banks-1:0] add_b;
  word_t [Banks-1:0] sum;
  write_t history_q;
  word_t [Banks-1:0] history_data_q;
  // verilator lint_off UNUSEDSIGNAL
  // the mode of a beat is spent before write back
  op_t write_op;
  // verilator lint_on UNUSEDSIGNAL

  // banks
  logic [Banks-1:0] read_enable;
  logic [Banks-1:0][RamAddrWidth-1:0] read_addr;
  word_t [Banks-1:0] read_data;
  logic [Slots-1:0][Groups-1:0][Banks-1:0] written_q;

  // drain
  logic draining_q;
  logic drain_start;
  logic drain_finish;
  logic drain_cmd_valid;
  drain_cmd_t drain_cmd;
  drain_cmd_t drain_request;
  slot_t drain_slot_q;
  pool_mode_e drain_mode_q;
  dim_t drain_dim_q;
  logic drain_zero_q;
  beat_count_t drain_beat_q;
  beat_count_t drain_beats_q;
  logic drain_urgent_q;
  logic [1:0] drain_bank;
  group_t drain_group;
  logic drain_want;
  logic drain_read;
  logic d1_valid_q;
  logic [1:0] d1_bank_q;
  logic d1_written_q;
  logic d1_last_q;
  logic d1_zero_q;
  pool_mode_e d1_mode_q;
  logic [4:0] d1_lanes_q;
  logic d1_word_end_q;
  dim_t drain_left;
  drain_count_t drain_count;

  // partial sums: copies of the drained word and the fold
  copy_log2_t drain_copies_log2_q;
  copy_t drain_copy_q;
  logic [Groups-1:0][Banks-1:0] drain_written_q;
  logic [MaxCopies-1:0] drain_copy_written;
  logic drain_word_end;
  copy_t drain_next_copy;
  group_t drain_read_group;
  drain_count_t fold_words_q;
  logic fold_word_valid;

  // lane rotation into bank order
  op_t in_op;
  word_t [Banks-1:0] in_value;
  logic [1:0] in_bank0;
  always_comb begin
    in_bank0 = in.first_elem[5:4];
    in_base = '0;
    in_base.valid = in_valid;
    in_base.slot = in.slot;
    in_base.group = group_t'(in.first_elem[8:6]);
    in_base.mode = in_mode;
    in_base.last = in.last;
    in_value = '0;
    for (int block = 0; block < Banks; block++) begin
      if (7'(block * BankLanes) < in.lanes && 10'(in.first_elem) + 10'(block * BankLanes) < in_dim)
      begin
        in_base.banks[2'(in_bank0+2'(block))] = 1'b1;
      end
      in_value[2'(in_bank0+2'(block))] = in.value[block*BankLanes+:BankLanes];
    end
  end

  // The front never stalls, so a beat issues exactly FrontStages cycles after
  // it enters. The beats that will sit in p1, p2 and the first two adder
  // stages at its issue are the ones in the front now. A beat goes to the
  // lowest copy of its word that none of them holds, and waits at the input
  // only when every copy of its slot is taken.
  always_comb begin
    for (int copy = 0; copy < MaxCopies; copy++) begin
      op_t candidate;
      candidate = in_base;
      candidate.group = copy_group(in_base.group, copy_t'(copy), in_copies_log2);
      copy_blocked[copy] = copy >= (1 << in_copies_log2);
      for (int stage = 0; stage < HazardDistance; stage++) begin
        if (same_word(candidate, front_q[stage])) copy_blocked[copy] = 1'b1;
      end
    end

    hazard  = &copy_blocked;
    in_copy = '0;
    for (int copy = MaxCopies - 1; copy >= 0; copy--) begin
      if (!copy_blocked[copy]) in_copy = copy_t'(copy);
    end

    in_op = in_base;
    in_op.group = copy_group(in_base.group, in_copy, in_copies_log2);
  end

  // a drain read that has waited asks for a cycle its bank is free at issue
  always_comb begin
    drain_bubble = drain_urgent_q;
    for (int stage = 0; stage < FrontStages; stage++) begin
      if (!front_q[stage].valid || !front_q[stage].banks[drain_bank]) drain_bubble = 1'b0;
    end
  end

  assign in_ready   = !hazard && !drain_bubble;
  assign front_take = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < FrontStages; stage++) front_q[stage] <= '0;
    end else begin
      front_q[0] <= in_op;
      front_q[0].valid <= front_take;
      for (int stage = 1; stage < FrontStages; stage++) front_q[stage] <= front_q[stage-1];
    end
  end

  // The operand registers load every cycle and the valid bit in front_q
  // marks the beats taken, so the hazard check never reaches the 64
  // multipliers.
  always_ff @(posedge clk) begin
    front_value_q  <= in_value;
    front_weight_q <= in_mode == PoolWsum ? in.weight : One;
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_mul_bank
    for (genvar lane = 0; lane < BankLanes; lane++) begin : g_mul_lane
      mrb_fp_mul u_mul (
          .clk    (clk),
          .enable (1'b1),
          .a      (front_value_q[bank][lane]),
          .b      (front_weight_q),
          .product(product[bank][lane])
      );
    end
  end

  // issue: every beat that reaches the end of the front
  assign issue_op = front_q[FrontStages-1];
  assign issue = issue_op.valid;

  // a drain read takes a bank the issuing beat leaves free
  assign drain_bank = drain_beat_q[1:0];
  assign drain_group = group_t'(drain_beat_q[4:2]);
  assign drain_want = draining_q && 32'(drain_count) + 32'(fold_words_q) < DrainFifoDepth;

  // Copy 0 of a word is always read. A later copy is read only if a row wrote
  // it, so a bag whose rows never met at the input drains at one word a cycle.
  always_comb begin
    for (int copy = 0; copy < MaxCopies; copy++) begin
      drain_copy_written[copy] = copy < (1 << drain_copies_log2_q) &&
          drain_written_q[copy_group(drain_group, copy_t'(copy), drain_copies_log2_q)][drain_bank];
    end

    drain_word_end  = 1'b1;
    drain_next_copy = '0;
    for (int copy = MaxCopies - 1; copy >= 0; copy--) begin
      if (copy_t'(copy) > drain_copy_q && drain_copy_written[copy]) begin
        drain_word_end  = 1'b0;
        drain_next_copy = copy_t'(copy);
      end
    end
  end

  assign drain_read_group = copy_group(drain_group, drain_copy_q, drain_copies_log2_q);
  assign drain_read = drain_want && !(issue && issue_op.banks[drain_bank]);

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      read_enable[bank] = 1'b0;
      read_addr[bank]   = word_addr(issue_op.slot, issue_op.group);
      if (drain_read && drain_bank == 2'(bank)) begin
        read_enable[bank] = 1'b1;
        read_addr[bank]   = word_addr(drain_slot_q, drain_read_group);
      end else if (issue && issue_op.banks[bank]) begin
        read_enable[bank] = 1'b1;
      end
    end
  end

  // written bits: the first write of a bag ignores the stored word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      if (open_valid) written_q[open_slot] <= '0;
      if (issue) begin
        written_q[issue_op.slot][issue_op.group] <=
            written_q[issue_op.slot][issue_op.group] | issue_op.banks;
      end
    end
  end

  // p1: stored word arrives, merge writes the read missed
  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      stored[bank] = read_data[bank];
      if (history_q.valid && history_q.banks[bank] && history_q.slot == p1_q.slot &&
          history_q.group == p1_q.group) begin
        stored[bank] = history_data_q[bank];
      end
      if (write_op.valid && write_op.banks[bank] && write_op.slot == p1_q.slot &&
          write_op.group == p1_q.group) begin
        stored[bank] = sum[bank];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_q <= '0;
      p2_q <= '0;
      for (int stage = 0; stage < FpAddStages; stage++) add_q[stage] <= '0;
      history_q <= '0;
    end else begin
      p1_q     <= issue ? issue_op : '0;
      p2_q     <= p1_q;
      add_q[0] <= p2_q;
      for (int stage = 1; stage < FpAddStages; stage++) add_q[stage] <= add_q[stage-1];
      history_q <= '{
          valid: write_op.valid,
          slot: write_op.slot,
          group: write_op.group,
          banks: write_op.banks
      };
    end
  end

  always_ff @(posedge clk) begin
    p1_addend_q <= product;
    if (issue) begin
      for (int bank = 0; bank < Banks; bank++) begin
        p1_first_q[bank] <= !written_q[issue_op.slot][issue_op.group][bank];
      end
    end
    p2_addend_q <= p1_addend_q;
    p2_first_q  <= p1_first_q;
    p2_stored_q <= stored;
    for (int bank = 0; bank < Banks; bank++) begin
      p2_forward_q[bank] <= add_q[FpAddStages-2].valid && add_q[FpAddStages-2].banks[bank] &&
          p1_q.valid && add_q[FpAddStages-2].slot == p1_q.slot &&
          add_q[FpAddStages-2].group == p1_q.group;
    end
    history_data_q <= sum;
  end

  // p2: operands into the adders
  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      for (int lane = 0; lane < BankLanes; lane++) begin
        fp32_t addend;
        fp32_t current;
        addend  = p2_addend_q[bank][lane];
        current = p2_forward_q[bank] ? sum[bank][lane] : p2_stored_q[bank][lane];
        if (p2_q.mode == PoolMax) begin
          add_a[bank][lane] = p2_first_q[bank] ? addend : mrb_fp_pkg::fp32_max(addend, current);
          add_b[bank][lane] = NegZero;
        end else begin
          add_a[bank][lane] = addend;
          add_b[bank][lane] = p2_first_q[bank] ? NegZero : current;
        end
      end
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_add_bank
    for (genvar lane = 0; lane < BankLanes; lane++) begin : g_add_lane
      mrb_fp_add u_add (
          .clk   (clk),
          .enable(1'b1),
          .a     (add_a[bank][lane]),
          .b     (add_b[bank][lane]),
          .sum   (sum[bank][lane])
      );
    end
  end

  // write back
  assign write_op = add_q[FpAddStages-1];
  assign row_done_valid = write_op.valid && write_op.last;
  assign row_done_slot = write_op.slot;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    mrb_ram_1r1w #(
        .Width($bits(word_t)),
        .Depth(RamDepth)
    ) u_ram (
        .clk         (clk),
        .read_enable (read_enable[bank]),
        .read_addr   (read_addr[bank]),
        .rdata       (read_data[bank]),
        .write_enable(write_op.valid && write_op.banks[bank]),
        .write_addr  (word_addr(write_op.slot, write_op.group)),
        .wdata       (sum[bank])
    );
  end

  assign drain_request = '{
          slot: drain_slot,
          mode: drain_mode,
          dim: drain_dim,
          zero: drain_zero,
          copies_log2: drain_copies_log2
      };

  // Drain commands queue ahead of the reader, so the next vector starts in the
  // cycle after the last read of the one before.
  mrb_fifo #(
      .T    (drain_cmd_t),
      .Depth(2)
  ) u_drain_cmd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (drain_request),
      .push_valid(drain_valid),
      .push_ready(drain_ready),
      .pop_data  (drain_cmd),
      .pop_valid (drain_cmd_valid),
      .pop_ready (drain_start),
      .count     ()
  );

  assign drain_finish = drain_read && drain_word_end && drain_beat_q + 1'b1 == drain_beats_q;
  assign drain_start  = drain_cmd_valid && (!draining_q || drain_finish);
  assign drain_left   = drain_dim_q - {drain_beat_q[4:0], 4'b0000};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_q          <= 1'b0;
      drain_slot_q        <= '0;
      drain_mode_q        <= PoolSum;
      drain_dim_q         <= '0;
      drain_zero_q        <= 1'b0;
      drain_copies_log2_q <= '0;
      drain_written_q     <= '0;
      drain_beat_q        <= '0;
      drain_copy_q        <= '0;
      drain_beats_q       <= '0;
      drain_urgent_q      <= 1'b0;
      d1_valid_q          <= 1'b0;
      d1_bank_q           <= '0;
      d1_written_q        <= 1'b0;
      d1_word_end_q       <= 1'b0;
      d1_last_q           <= 1'b0;
      d1_zero_q           <= 1'b0;
      d1_mode_q           <= PoolSum;
      d1_lanes_q          <= '0;
      fold_words_q        <= '0;
    end else begin
      if (drain_start) begin
        draining_q          <= 1'b1;
        drain_slot_q        <= drain_cmd.slot;
        drain_mode_q        <= drain_cmd.mode;
        drain_dim_q         <= drain_cmd.dim;
        drain_zero_q        <= drain_cmd.zero;
        drain_copies_log2_q <= drain_cmd.copies_log2;
        drain_written_q     <= written_q[drain_cmd.slot];
        drain_beat_q        <= '0;
        drain_copy_q        <= '0;
        drain_beats_q       <= beat_count_t'((drain_cmd.dim + 10'(BankLanes - 1)) >> 4);
      end else if (drain_read) begin
        if (drain_word_end) begin
          drain_beat_q <= drain_beat_q + 1'b1;
          drain_copy_q <= '0;
        end else begin
          drain_copy_q <= drain_next_copy;
        end
        if (drain_finish) draining_q <= 1'b0;
      end
      drain_urgent_q <= drain_want && !drain_read;
      d1_valid_q     <= drain_read;
      if (drain_read) begin
        d1_bank_q     <= drain_bank;
        d1_written_q  <= drain_copy_written[drain_copy_q];
        d1_word_end_q <= drain_word_end;
        d1_last_q     <= drain_finish;
        d1_zero_q     <= drain_zero_q;
        d1_mode_q     <= drain_mode_q;
        d1_lanes_q    <= drain_left >= dim_t'(BankLanes) ? 5'(BankLanes) : 5'(drain_left);
      end
      fold_words_q <= fold_words_q + drain_count_t'(drain_read && drain_word_end) -
          drain_count_t'(fold_word_valid);
    end
  end

  // partial sums of the copies, then zero rows and the output FIFO
  mrb_pool_fold #(
      .Levels   (FoldLevels),
      .FifoDepth(DrainFifoDepth)
  ) u_fold (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (d1_valid_q),
      .in_written (d1_written_q),
      .in_word_end(d1_word_end_q),
      .in_last    (d1_last_q),
      .in_zero    (d1_zero_q),
      .in_mode    (d1_mode_q),
      .in_lanes   (d1_lanes_q),
      .in_value   (read_data[d1_bank_q]),
      .word_valid (fold_word_valid),
      .count      (drain_count),
      .acc_valid  (acc_valid),
      .acc        (acc),
      .acc_ready  (acc_ready)
  );

`ifndef SYNTHESIS
  mrb_pool_acc_in_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> 7'(in.first_elem[5:0]) + in.lanes <= 7'd64);
  mrb_pool_acc_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in
  ));
  mrb_pool_acc_no_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !same_word(
      issue_op, p1_q
  ) && !same_word(
      issue_op, add_q[1]
  ));
  mrb_pool_acc_front_length :
  assert property (@(posedge clk) disable iff (!rst_n) FrontStages >= HazardDistance);
  mrb_pool_acc_copy_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_take |-> 32'(in_copy) < (1 << in_copies_log2));
  mrb_pool_acc_copy_rows_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> 32'(in_base.group) < (Groups >> in_copies_log2));
  mrb_pool_acc_drain_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      draining_q |-> !(issue && issue_op.slot == drain_slot_q) &&
      !(write_op.valid && write_op.slot == drain_slot_q));
  mrb_pool_acc_fold_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_read && drain_copy_q != '0 |-> drain_copy_written[drain_copy_q]);
  mrb_pool_acc_fold_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fold_words_q) + 32'(drain_count) <= DrainFifoDepth);
  mrb_pool_acc_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_read && issue |-> !issue_op.banks[drain_bank]);
  mrb_pool_acc_open_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid |-> !(issue && issue_op.slot == open_slot) &&
      !(draining_q && drain_slot_q == open_slot) &&
      !(drain_cmd_valid && drain_cmd.slot == open_slot));
  mrb_pool_acc_drain_valid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_valid && !acc_ready |=> acc_valid && $stable(
      acc
  ));
`endif

endmodule

module mrb_pool_fold
  import mrb_pkg::*;
#(
    parameter int unsigned Levels = 2,
    parameter int unsigned FifoDepth = 16,
    localparam int unsigned BankLanes = 16,
    localparam int unsigned CountWidth = $clog2(FifoDepth + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  logic                              in_written,
    input  logic                              in_word_end,
    input  logic                              in_last,
    input  logic                              in_zero,
    input  pool_mode_e                        in_mode,
    input  logic       [           4:0]       in_lanes,
    input  logic       [ BankLanes-1:0][31:0] in_value,
    output logic                              word_valid,
    output logic       [CountWidth-1:0]       count,
    output logic                              acc_valid,
    output acc_beat_t                         acc,
    input  logic                              acc_ready
);

  localparam int unsigned FoldLevels = Levels;
  localparam fp32_t NegZero = 32'h8000_0000;

  typedef logic [BankLanes-1:0][31:0] word_t;

  // one drain read on its way through the fold
  typedef struct packed {
    logic       valid;
    logic       written;
    logic       word_end;
    logic       last;
    logic       zero;
    pool_mode_e mode;
    logic [4:0] lanes;
  } fold_t;

  fold_t fold_in[FoldLevels+1];
  word_t fold_value[FoldLevels+1];
  fold_t fold_first_q;
  word_t fold_first_value_q;
  fold_t fold_out;
  word_t fold_out_value;
  word_t drain_value;

  // fold input: the word read, registered off the banks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_first_q <= '0;
    end else begin
      fold_first_q <= '{
          valid: in_valid,
          written: in_written,
          word_end: in_word_end,
          last: in_last,
          zero: in_zero,
          mode: in_mode,
          lanes: in_lanes
      };
    end
  end

  always_ff @(posedge clk) begin
    fold_first_value_q <= in_value;
  end

  assign fold_in[0] = fold_first_q;
  assign fold_value[0] = fold_first_value_q;

  // Each level adds the copies of a word in pairs. A copy that opens a pair
  // waits in the held register, and one that ends its word alone passes
  // through the adder with -0.0 as the other operand, which leaves it unchanged.
  for (genvar level = 0; level < FoldLevels; level++) begin : g_fold
    logic held_valid_q;
    logic held_written_q;
    word_t held_value_q;
    fold_t stage_q[FpAddStages];
    fold_t next;
    word_t pair_a;
    word_t pair_b;
    logic pair;

    assign pair = held_valid_q && fold_in[level].valid;

    always_comb begin
      next = fold_in[level];
      next.valid = fold_in[level].valid && (held_valid_q || fold_in[level].word_end);
      next.written = fold_in[level].written || (pair && held_written_q);
      for (int lane = 0; lane < BankLanes; lane++) begin
        pair_b[lane] = NegZero;
        if (pair && held_written_q && fold_in[level].written) begin
          if (fold_in[level].mode == PoolMax) begin
            pair_a[lane] = mrb_fp_pkg::fp32_max(held_value_q[lane], fold_value[level][lane]);
          end else begin
            pair_a[lane] = held_value_q[lane];
            pair_b[lane] = fold_value[level][lane];
          end
        end else if (pair && held_written_q) begin
          pair_a[lane] = held_value_q[lane];
        end else begin
          pair_a[lane] = fold_value[level][lane];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_valid_q   <= 1'b0;
        held_written_q <= 1'b0;
        for (int stage = 0; stage < FpAddStages; stage++) stage_q[stage] <= '0;
      end else begin
        if (pair) begin
          held_valid_q <= 1'b0;
        end else if (fold_in[level].valid && !fold_in[level].word_end) begin
          held_valid_q   <= 1'b1;
          held_written_q <= fold_in[level].written;
        end
        stage_q[0] <= next;
        for (int stage = 1; stage < FpAddStages; stage++) stage_q[stage] <= stage_q[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      if (!held_valid_q) held_value_q <= fold_value[level];
    end

    for (genvar lane = 0; lane < BankLanes; lane++) begin : g_lane
      mrb_fp_add u_add (
          .clk   (clk),
          .enable(1'b1),
          .a     (pair_a[lane]),
          .b     (pair_b[lane]),
          .sum   (fold_value[level+1][lane])
      );
    end

    assign fold_in[level+1] = stage_q[FpAddStages-1];
  end

  assign fold_out = fold_in[FoldLevels];
  assign fold_out_value = fold_value[FoldLevels];

  // words no row wrote read as +0.0, and a zero row is applied here once
  always_comb begin
    for (int lane = 0; lane < BankLanes; lane++) begin
      fp32_t value;
      value = fold_out_value[lane];
      if (fold_out.zero) begin
        if (fold_out.mode == PoolMax) begin
          value = mrb_fp_pkg::fp32_max(value, '0);
        end else if (value == NegZero) begin
          value = '0;
        end else if (value[30:23] == 8'hff && value[22:0] != '0) begin
          value = mrb_fp_pkg::CanonicalNan;
        end
      end
      drain_value[lane] = fold_out.written && 5'(lane) < fold_out.lanes ? value : '0;
    end
  end

  // the reader holds back while the words in the fold and the FIFO could fill it,
  // so the FIFO always has room
  mrb_pool_in_fifo #(
      .T             (acc_beat_t),
      .Depth         (FifoDepth),
      .PushNeverWaits(1'b1)
  ) u_drain_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data ('{data: drain_value, last: fold_out.last}),
      .push_valid(fold_out.valid),
      .push_ready(),
      .pop_data  (acc),
      .pop_valid (acc_valid),
      .pop_ready (acc_ready),
      .count     (count)
  );

  assign word_valid = fold_out.valid;

`ifndef SYNTHESIS
  mrb_pool_fold_held_word :
  assert property (@(posedge clk) disable iff (!rst_n) fold_out.valid |-> fold_out.word_end);
`endif

endmodule

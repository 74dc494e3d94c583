module mrb_optim_scale
  import mrb_pkg::*;
  import mrb_fp_pkg::*;
  import mrb_optim_pkg::*;
#(
    localparam int unsigned NumBanks = 2,
    localparam int unsigned LaneCountWidth = $clog2(NumBanks * FpAddStages + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             beat_valid,
    input  opt_ticket_t                      beat_ticket,
    input  group_t                           beat_data,
    input  lane_mask_t                       beat_lanes,
    input  logic                             beat_first,
    input  dim_t                             beat_dim,
    output logic        [LaneCountWidth-1:0] free_lanes,
    output logic        [      NumBanks-1:0] mean_valid,
    output opt_ticket_t [      NumBanks-1:0] mean_ticket,
    output fp32_t       [      NumBanks-1:0] mean,
    input  logic                             step_valid,
    input  opt_ticket_t                      step_ticket,
    input  logic                             step_adagrad,
    input  fp32_t                            step_state,
    input  fp32_t                            step_mean,
    input  fp32_t                            step_rate,
    input  fp32_t                            step_epsilon,
    output logic                             factor_valid,
    output opt_ticket_t                      factor_ticket,
    output fp32_t                            factor,
    output fp32_t                            new_state
);

  // each bank has one accumulation lane per adder stage, so every lane adds
  // once per pass of its bank's adder
  localparam int unsigned BankLanes = FpAddStages;
  localparam int unsigned AccLanes = NumBanks * BankLanes;
  localparam int unsigned LaneWidth = $clog2(AccLanes);
  localparam int unsigned TurnWidth = $clog2(BankLanes);
  localparam int unsigned TreeLevels = 4;
  localparam int unsigned BlockDelay = FpMulStages + TreeLevels * FpAddStages;
  localparam int unsigned NumDims = MaxDim / MinDim;

  typedef logic [LaneWidth-1:0] lane_t;
  typedef logic [TurnWidth-1:0] turn_t;

  typedef struct packed {
    opt_ticket_t ticket;
    logic        adagrad;
    fp32_t       rate;
    fp32_t       epsilon;
    fp32_t       state;
  } chain_t;

  typedef struct packed {
    opt_ticket_t ticket;
    logic        adagrad;
    fp32_t       rate;
    fp32_t       state;
  } divide_t;

  // reciprocal of every dimension
  fp32_t recip_table[NumDims];
  for (genvar d = 0; d < NumDims; d++) begin : g_recip
    localparam fp32_t Recip = recip_of(MinDim * (d + 1));
    assign recip_table[d] = Recip;
  end

  // lanes
  logic [AccLanes-1:0] lane_busy_q;
  logic [AccLanes-1:0] lane_have_q;
  logic [AccLanes-1:0] lane_pending_q;
  opt_ticket_t lane_ticket_q[AccLanes];
  fp32_t lane_recip_q[AccLanes];
  fp32_t lane_sum_q[AccLanes];
  group_count_t lane_blocks_q[AccLanes];
  group_count_t lane_taken_q[AccLanes];
  lane_t current_lane_q;
  lane_t free_lane;
  lane_t beat_lane;
  turn_t turn_q;
  lane_t [NumBanks-1:0] slot;

  always_comb begin
    free_lane = '0;
    for (int l = AccLanes - 1; l >= 0; l--) begin
      if (!lane_busy_q[l]) free_lane = lane_t'(l);
    end
  end

  assign free_lanes = LaneCountWidth'($countones(~lane_busy_q));
  assign beat_lane = beat_first ? free_lane : current_lane_q;

  // squares
  group_t squares;
  for (genvar i = 0; i < GroupLanes; i++) begin : g_square
    fp32_t operand;
    assign operand = beat_lanes[i] ? beat_data[i] : 32'h0;
    mrb_fp_mul u_mul (
        .clk    (clk),
        .enable (1'b1),
        .a      (operand),
        .b      (operand),
        .product(squares[i])
    );
  end

  // balanced tree over the sixteen squares
  fp32_t level1[8];
  fp32_t level2[4];
  fp32_t level3[2];
  fp32_t block_sum;
  for (genvar i = 0; i < 8; i++) begin : g_level1
    mrb_fp_add u_add (
        .clk   (clk),
        .enable(1'b1),
        .a     (squares[2*i]),
        .b     (squares[2*i+1]),
        .sum   (level1[i])
    );
  end
  for (genvar i = 0; i < 4; i++) begin : g_level2
    mrb_fp_add u_add (
        .clk   (clk),
        .enable(1'b1),
        .a     (level1[2*i]),
        .b     (level1[2*i+1]),
        .sum   (level2[i])
    );
  end
  for (genvar i = 0; i < 2; i++) begin : g_level3
    mrb_fp_add u_add (
        .clk   (clk),
        .enable(1'b1),
        .a     (level2[2*i]),
        .b     (level2[2*i+1]),
        .sum   (level3[i])
    );
  end
  mrb_fp_add u_level4 (
      .clk   (clk),
      .enable(1'b1),
      .a     (level3[0]),
      .b     (level3[1]),
      .sum   (block_sum)
  );

  logic [BlockDelay-1:0] block_valid_q;
  lane_t block_lane_q[BlockDelay];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_valid_q <= '0;
    end else begin
      block_valid_q <= {block_valid_q[BlockDelay-2:0], beat_valid};
    end
  end

  always_ff @(posedge clk) begin
    block_lane_q[0] <= beat_lane;
    for (int s = 1; s < BlockDelay; s++) block_lane_q[s] <= block_lane_q[s-1];
  end

  // block sums wait per lane for the lane's turn at the adder
  logic [AccLanes-1:0] fifo_push;
  logic [AccLanes-1:0] fifo_pop;
  logic [AccLanes-1:0] fifo_valid;
  fp32_t fifo_data[AccLanes];

  for (genvar l = 0; l < AccLanes; l++) begin : g_lane_fifo
    assign fifo_push[l] = block_valid_q[BlockDelay-1] && block_lane_q[BlockDelay-1] == lane_t'(l);
    mrb_fifo #(
        .T             (fp32_t),
        .Depth         (MaxGroups),
        .PushNeverWaits(1'b1)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_data (block_sum),
        .push_valid(fifo_push[l]),
        .push_ready(),
        .pop_data  (fifo_data[l]),
        .pop_valid (fifo_valid[l]),
        .pop_ready (fifo_pop[l]),
        .count     ()
    );
  end

  // serial sum in block order, one lane per cycle in each bank
  fp32_t [NumBanks-1:0] acc_sum;
  fp32_t [NumBanks-1:0] slot_sum;
  logic [NumBanks-1:0] slot_done;

  always_comb begin
    fifo_pop = '0;
    for (int b = 0; b < NumBanks; b++) begin
      slot[b] = lane_t'(b * BankLanes) + lane_t'(turn_q);
      fifo_pop[slot[b]] = fifo_valid[slot[b]];
      slot_sum[b] = lane_pending_q[slot[b]] ? acc_sum[b] : lane_sum_q[slot[b]];
      slot_done[b] = !fifo_valid[slot[b]] && lane_busy_q[slot[b]] && lane_have_q[slot[b]] &&
          lane_taken_q[slot[b]] == lane_blocks_q[slot[b]];
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    mrb_fp_add u_accumulate (
        .clk   (clk),
        .enable(1'b1),
        .a     (slot_sum[b]),
        .b     (fifo_data[slot[b]]),
        .sum   (acc_sum[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_busy_q    <= '0;
      lane_have_q    <= '0;
      lane_pending_q <= '0;
      current_lane_q <= '0;
      turn_q         <= '0;
      for (int l = 0; l < AccLanes; l++) begin
        lane_ticket_q[l] <= '0;
        lane_recip_q[l]  <= '0;
        lane_sum_q[l]    <= '0;
        lane_blocks_q[l] <= '0;
        lane_taken_q[l]  <= '0;
      end
    end else begin
      turn_q <= turn_q == turn_t'(BankLanes - 1) ? '0 : turn_q + 1'b1;

      if (beat_valid && beat_first) begin
        current_lane_q            <= free_lane;
        lane_busy_q[free_lane]    <= 1'b1;
        lane_ticket_q[free_lane]  <= beat_ticket;
        lane_blocks_q[free_lane]  <= groups_of(beat_dim);
        lane_recip_q[free_lane]   <= recip_table[6'(beat_dim[9:3] - 7'd1)];
        lane_taken_q[free_lane]   <= '0;
        lane_have_q[free_lane]    <= 1'b0;
        lane_pending_q[free_lane] <= 1'b0;
      end

      for (int b = 0; b < NumBanks; b++) begin
        if (fifo_valid[slot[b]]) begin
          lane_taken_q[slot[b]] <= lane_taken_q[slot[b]] + 1'b1;
          if (!lane_have_q[slot[b]]) begin
            lane_sum_q[slot[b]]  <= fifo_data[slot[b]];
            lane_have_q[slot[b]] <= 1'b1;
          end else begin
            lane_pending_q[slot[b]] <= 1'b1;
          end
        end else if (slot_done[b]) begin
          lane_busy_q[slot[b]]    <= 1'b0;
          lane_have_q[slot[b]]    <= 1'b0;
          lane_pending_q[slot[b]] <= 1'b0;
        end else if (lane_pending_q[slot[b]]) begin
          lane_sum_q[slot[b]]     <= acc_sum[b];
          lane_pending_q[slot[b]] <= 1'b0;
        end
      end
    end
  end

  // mean square, per bank
  logic [NumBanks-1:0][FpMulStages-1:0] mean_valid_q;
  opt_ticket_t mean_ticket_q[NumBanks][FpMulStages];

  for (genvar b = 0; b < NumBanks; b++) begin : g_mean
    mrb_fp_mul u_mean (
        .clk    (clk),
        .enable (1'b1),
        .a      (slot_sum[b]),
        .b      (lane_recip_q[slot[b]]),
        .product(mean[b])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mean_valid_q[b] <= '0;
      end else begin
        mean_valid_q[b] <= {mean_valid_q[b][FpMulStages-2:0], slot_done[b]};
      end
    end

    always_ff @(posedge clk) begin
      mean_ticket_q[b][0] <= lane_ticket_q[slot[b]];
      for (int s = 1; s < FpMulStages; s++) mean_ticket_q[b][s] <= mean_ticket_q[b][s-1];
    end

    assign mean_valid[b]  = mean_valid_q[b][FpMulStages-1];
    assign mean_ticket[b] = mean_ticket_q[b][FpMulStages-1];
  end

  // G' = G + m
  fp32_t next_state;
  logic [FpAddStages-1:0] state_valid_q;
  chain_t state_side_q[FpAddStages];

  mrb_fp_add u_state (
      .clk   (clk),
      .enable(1'b1),
      .a     (step_state),
      .b     (step_mean),
      .sum   (next_state)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_valid_q <= '0;
    end else begin
      state_valid_q <= {state_valid_q[FpAddStages-2:0], step_valid};
    end
  end

  always_ff @(posedge clk) begin
    state_side_q[0] <= '{
        ticket: step_ticket,
        adagrad: step_adagrad,
        rate: step_rate,
        epsilon: step_epsilon,
        state: '0
    };
    for (int s = 1; s < FpAddStages; s++) state_side_q[s] <= state_side_q[s-1];
  end

  // d = sqrt(G')
  chain_t root_in;
  chain_t root_side;
  logic root_valid;
  fp32_t root;

  always_comb begin
    root_in = state_side_q[FpAddStages-1];
    root_in.state = next_state;
  end

  mrb_fp_sqrt #(
      .tag_t(chain_t)
  ) u_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (state_valid_q[FpAddStages-1]),
      .radicand (next_state),
      .in_tag   (root_in),
      .out_valid(root_valid),
      .root     (root),
      .out_tag  (root_side)
  );

  // e = d + eps
  fp32_t denominator;
  logic [FpAddStages-1:0] denom_valid_q;
  chain_t denom_side_q[FpAddStages];

  mrb_fp_add u_denominator (
      .clk   (clk),
      .enable(1'b1),
      .a     (root),
      .b     (root_side.epsilon),
      .sum   (denominator)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      denom_valid_q <= '0;
    end else begin
      denom_valid_q <= {denom_valid_q[FpAddStages-2:0], root_valid};
    end
  end

  always_ff @(posedge clk) begin
    denom_side_q[0] <= root_side;
    for (int s = 1; s < FpAddStages; s++) denom_side_q[s] <= denom_side_q[s-1];
  end

  // f = lr / e
  divide_t quotient_in;
  divide_t quotient_side;
  logic quotient_valid;
  fp32_t quotient;

  assign quotient_in = '{
          ticket: denom_side_q[FpAddStages-1].ticket,
          adagrad: denom_side_q[FpAddStages-1].adagrad,
          rate: denom_side_q[FpAddStages-1].rate,
          state: denom_side_q[FpAddStages-1].state
      };

  mrb_fp_div #(
      .TagWidth($bits(divide_t))
  ) u_divide (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (denom_valid_q[FpAddStages-1]),
      .a        (denom_side_q[FpAddStages-1].rate),
      .b        (denominator),
      .in_tag   (quotient_in),
      .out_valid(quotient_valid),
      .result   (quotient),
      .out_tag  (quotient_side)
  );

  // SGD rows take the same path and keep the learning rate as their factor
  assign factor_valid = quotient_valid;
  assign factor_ticket = quotient_side.ticket;
  assign factor = quotient_side.adagrad ? quotient : quotient_side.rate;
  assign new_state = quotient_side.state;

`ifndef SYNTHESIS
  mrb_optim_scale_lane_on_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_first |-> free_lanes != '0);
  mrb_optim_scale_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push != '0 |-> lane_busy_q[block_lane_q[BlockDelay-1]]);
`endif

endmodule

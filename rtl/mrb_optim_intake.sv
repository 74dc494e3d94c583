module mrb_optim_intake
  import mrb_pkg::*;
  import mrb_optim_pkg::*;
#(
    parameter int unsigned SkipQueueDepth = 4,
    localparam int unsigned ScaleBanks = 2,
    localparam int unsigned LaneCountWidth = $clog2(ScaleBanks * FpAddStages + 1),
    localparam int unsigned SkipCountWidth = $clog2(SkipQueueDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // dispatch and headers
    input logic bag_valid,
    input bag_ctx_t bag,
    input logic grad_valid,
    input grad_vec_t grad,
    output logic grad_ready,

    // decision
    output optim_ctx_t slot_ctx,
    output logic header_pipe,
    output opt_need_t need,
    input logic space_room,
    input logic [LaneCountWidth-1:0] free_lanes,
    input logic [SkipCountWidth-1:0] skip_count,
    input opt_ticket_t alloc_ticket,
    output logic alloc_valid,
    output logic header_claim,
    output logic skip_take,

    // gradient beats of the decided headers, in order
    input logic grad_beat_valid,
    input logic grad_beat_last,
    output logic grad_beat_ready,
    output logic beat_take,
    output logic beat_skip,
    output opt_skip_t beat_skip_info,
    output opt_ticket_t beat_ticket,
    output logic beat_adagrad,
    output dim_t beat_dim,
    output group_idx_t beat_group,
    output lane_mask_t beat_lanes
);

  localparam int unsigned NumSlotCtx = NumPorts * MaxSlotsPerPipe;
  localparam int unsigned BeatQueueDepth = 2;

  typedef logic [LaneCountWidth-1:0] lane_count_t;
  typedef logic [SkipCountWidth-1:0] skip_count_t;

  // a decided header whose beats are expected
  typedef struct packed {
    logic        skip;
    opt_skip_t   skip_info;
    opt_ticket_t ticket;
    logic        adagrad;
    dim_t        dim;
  } intake_t;

  // gradient context of every slot, written at dispatch
  logic slot_read;

  mrb_ram_1r1w #(
      .Width($bits(optim_ctx_t)),
      .Depth(NumSlotCtx)
  ) u_slot_ctx (
      .clk         (clk),
      .read_enable (slot_read),
      .read_addr   ({grad.pipe, grad.slot}),
      .rdata       (slot_ctx),
      .write_enable(bag_valid && bag.grad),
      .write_addr  ({bag.pipe, bag.slot}),
      .wdata       (ctx_of_bag(bag))
  );

  // a header is taken with the read of its slot context and decided in the
  // next cycle, while the beats of earlier headers flow
  logic header_valid_q;
  logic header_error_q;
  logic header_take;
  logic intake_skip;
  opt_skip_t intake_skip_info;
  logic room;
  logic lane_room;
  lane_count_t lanes_promised_q;
  logic skip_queue_room;
  skip_count_t skips_promised_q;
  intake_t intake_in;
  intake_t beat_head;
  logic beat_queue_room;
  logic beat_head_valid;
  group_idx_t beat_group_q;
  logic [9:0] beat_left;
  logic lane_taken;

  assign intake_skip = slot_ctx.skip || header_error_q;
  assign need = opt_need_of(slot_ctx.fmt, slot_ctx.dim);
  assign lane_room = slot_ctx.optimizer != OptAdagrad || free_lanes > lanes_promised_q;
  assign skip_queue_room = 32'(skip_count) + 32'(skips_promised_q) < SkipQueueDepth;
  assign room = space_room && lane_room && beat_queue_room;
  assign header_take = header_valid_q && (intake_skip ? skip_queue_room && beat_queue_room : room);
  assign grad_ready = !header_valid_q || header_take;
  assign slot_read = grad_valid && grad_ready;
  assign alloc_valid = header_take && !intake_skip;
  assign header_claim = header_valid_q && !intake_skip;
  assign skip_take = header_take && intake_skip;

  assign intake_skip_info = '{
          report: '{
              queue_id: slot_ctx.queue_id,
              job: slot_ctx.job,
              bag: slot_ctx.bag,
              count_idx: slot_ctx.count_idx
          },
          error: header_error_q
      };
  assign intake_in = '{
          skip: intake_skip,
          skip_info: intake_skip_info,
          ticket: alloc_ticket,
          adagrad: slot_ctx.optimizer == OptAdagrad,
          dim: slot_ctx.dim
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_valid_q   <= 1'b0;
      header_pipe      <= 1'b0;
      header_error_q   <= 1'b0;
      lanes_promised_q <= '0;
      skips_promised_q <= '0;
      beat_group_q     <= '0;
    end else begin
      if (slot_read) begin
        header_valid_q <= 1'b1;
        header_pipe    <= grad.pipe;
        header_error_q <= grad.error;
      end else if (header_take) begin
        header_valid_q <= 1'b0;
      end
      lanes_promised_q <= lanes_promised_q +
          lane_count_t'(alloc_valid && slot_ctx.optimizer == OptAdagrad) - lane_count_t'(lane_taken);
      skips_promised_q <= skips_promised_q + skip_count_t'(header_take && intake_skip) -
          skip_count_t'(beat_take && beat_head.skip && grad_beat_last);
      if (beat_take) beat_group_q <= grad_beat_last ? '0 : beat_group_q + 1'b1;
    end
  end

  mrb_fifo #(
      .T    (intake_t),
      .Depth(BeatQueueDepth)
  ) u_beat_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (intake_in),
      .push_valid(header_take),
      .push_ready(beat_queue_room),
      .pop_data  (beat_head),
      .pop_valid (beat_head_valid),
      .pop_ready (beat_take && grad_beat_last),
      .count     ()
  );

  // gradient beats
  assign grad_beat_ready = beat_head_valid;
  assign beat_take = grad_beat_valid && grad_beat_ready;
  assign lane_taken = beat_take && !beat_head.skip && beat_head.adagrad && beat_group_q == '0;
  assign beat_left = beat_head.dim - {beat_group_q, 4'h0};
  assign beat_lanes = beat_left >= 10'd16 ? '1 : lane_mask_t'(16'h00ff);
  assign beat_skip = beat_head.skip;
  assign beat_skip_info = beat_head.skip_info;
  assign beat_ticket = beat_head.ticket;
  assign beat_adagrad = beat_head.adagrad;
  assign beat_dim = beat_head.dim;
  assign beat_group = beat_group_q;

`ifndef SYNTHESIS
  mrb_optim_intake_header_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      grad_valid && !grad_ready |=> grad_valid && $stable(
      grad
  ));
  mrb_optim_intake_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> space_room && lane_room);
`endif

endmodule

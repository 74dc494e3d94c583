module mrb_dequant
  import mrb_pkg::*;
  import mrb_fp_pkg::*;
#(
    // the beat sets every size here, the configuration is taken as in the other units
    /* verilator lint_off UNUSEDPARAM */
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input deq_in_t in,
    output logic in_ready,
    output logic out_valid,
    output deq_out_t out,
    input logic out_ready
);

  localparam int unsigned Lanes = LanesPerPipe;
  localparam int unsigned ScaleSigWidth = 11;
  localparam int unsigned Stages = 2 + FpAddStages;
  localparam int unsigned HalfBytes = DataBytes / 2;
  localparam int unsigned BufferDepth = 16;
  localparam int unsigned BufferPtrWidth = $clog2(BufferDepth);
  localparam int unsigned CreditWidth = $clog2(BufferDepth + 1);
  localparam int unsigned SkidDepth = 2;
  localparam int unsigned SkidCountWidth = $clog2(SkidDepth + 1);

  typedef struct packed {
    slot_t      slot;
    seq_t       seq;
    logic       last;
    logic       error;
    elem_idx_t  first_elem;
    logic [6:0] lanes;
    fp32_t      weight;
  } meta_t;

  typedef struct packed {
    logic [4:0]     exponent;
    logic infinite;
    logic           nan;
    fp32_t          bias;
  } scale_t;

  typedef logic [BufferPtrWidth-1:0] buffer_ptr_t;
  typedef logic [CreditWidth-1:0] credit_t;

  logic [Stages-1:0] valid_q;
  meta_t meta_q[Stages];
  logic second_half_q;
  logic take_half;
  logic is_int4;
  logic push;
  logic pop;
  logic space_q;
  credit_t occupancy_q;
  credit_t occupancy_d;

  // output buffer
  deq_out_t finished;
  deq_out_t buffer_rdata;
  logic buffer_write;
  logic buffer_read;
  logic reading_q;
  buffer_ptr_t write_ptr_q;
  buffer_ptr_t read_ptr_q;
  credit_t stored_q;

  // The two skid entries are separate registers so that they stay in flops,
  // because the read latency of a RAM macro would undo the skid.
  deq_out_t skid_first_q;
  deq_out_t skid_second_q;
  deq_out_t skid_head;
  logic [SkidCountWidth-1:0] skid_count_q;
  logic skid_write_ptr_q;
  logic skid_read_ptr_q;
  logic skid_room;

  logic [Lanes-1:0][7:0] lane_quant;
  fp32_t [Lanes-1:0] lane_word;
  logic [ScaleSigWidth-1:0] scale_sig;
  scale_t scale_d;
  scale_t scale_q;
  meta_t meta_d;
  fp32_t [Lanes-1:0] result;

  // The lanes never stall. A beat enters only with a free buffer entry
  // reserved for it, so out_ready reaches the skid pointers and the credit
  // count but no lane register and no buffer macro.
  assign is_int4     = in.fmt == FmtInt4;
  assign push        = in_valid && space_q;
  assign pop         = out_valid && out_ready;
  assign take_half   = push && is_int4;
  assign in_ready    = space_q && (!is_int4 || second_half_q);

  // credits
  assign occupancy_d = occupancy_q + credit_t'(push) - credit_t'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
      space_q     <= 1'b1;
    end else begin
      occupancy_q <= occupancy_d;
      space_q     <= occupancy_d != credit_t'(BufferDepth);
    end
  end

  // int4 beats leave as two halves of 64 elements
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_half_q <= 1'b0;
    end else if (take_half) begin
      second_half_q <= !second_half_q;
    end
  end

  // unpack lanes, the slices form the products
  always_comb begin
    logic [7:0] byte_value;
    logic [7:0] low_byte;
    logic [7:0] high_byte;
    logic [3:0] nibble;
    scale_sig = {in.scale[14:10] != '0, in.scale[9:0]};

    scale_d.exponent = in.scale[14:10] == '0 ? 5'd1 : in.scale[14:10];
    scale_d.infinite = in.scale[14:0] == 15'h7c00;
    scale_d.nan = in.scale[14:10] == '1 && in.scale[9:0] != '0;
    scale_d.bias = fp16_to_fp32(in.bias);

    for (int lane = 0; lane < Lanes; lane++) begin
      low_byte = in.data[8*(lane/2)+:8];
      high_byte = in.data[8*(HalfBytes+lane/2)+:8];
      byte_value = is_int4 && second_half_q ? high_byte : low_byte;
      nibble = lane % 2 == 0 ? byte_value[3:0] : byte_value[7:4];
      lane_quant[lane] = is_int4 ? {{4{nibble[3]}}, nibble} : in.data[8*lane+:8];
      case (in.fmt)
        FmtFp32: lane_word[lane] = lane < Fp32PerBeat ? in.data[32*(lane%Fp32PerBeat)+:32] : '0;
        FmtBf16, FmtFp16:
        lane_word[lane] = lane < 2 * Fp32PerBeat ? 32'(in.data[16*(lane%32)+:16]) : '0;
        default: lane_word[lane] = '0;
      endcase
    end

    meta_d.slot = in.slot;
    meta_d.seq = in.seq;
    meta_d.last = in.last && (!is_int4 || second_half_q);
    meta_d.error = in.error;
    meta_d.first_elem = in.first_elem + (is_int4 && second_half_q ? elem_idx_t'(Lanes) : '0);
    meta_d.lanes = in.fmt == FmtFp32 ? 7'(Fp32PerBeat) :
                   in.fmt == FmtBf16 || in.fmt == FmtFp16 ? 7'(2 * Fp32PerBeat) : 7'(Lanes);
    meta_d.weight = in.weight;
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    mrb_dequant_lane u_lane (
        .clk           (clk),
        .fmt           (in.fmt),
        .quant         (lane_quant[lane]),
        .word          (lane_word[lane]),
        .scale_sig     (scale_sig),
        .scale_sign    (in.scale[15]),
        .scale_exponent(scale_q.exponent),
        .scale_infinite(scale_q.infinite),
        .scale_nan     (scale_q.nan),
        .bias          (scale_q.bias),
        .result        (result[lane])
    );
  end

  // valid and sideband pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], push};
    end
  end

  always_ff @(posedge clk) begin
    meta_q[0] <= meta_d;
    for (int stage = 1; stage < Stages; stage++) meta_q[stage] <= meta_q[stage-1];
    scale_q <= scale_d;
  end

  always_comb begin
    finished.slot = meta_q[Stages-1].slot;
    finished.seq = meta_q[Stages-1].seq;
    finished.last = meta_q[Stages-1].last;
    finished.error = meta_q[Stages-1].error;
    finished.first_elem = meta_q[Stages-1].first_elem;
    finished.lanes = meta_q[Stages-1].lanes;
    finished.weight = meta_q[Stages-1].weight;
    finished.value = result;
  end

  // A buffer read is issued only when the skid can take its data even if
  // out_ready stays low, so the read enables of the buffer macros see flops
  // alone. Two entries cover the read latency and keep one beat per cycle.
  assign buffer_write = valid_q[Stages-1];
  assign skid_room    = SkidCountWidth'(reading_q) + skid_count_q < SkidCountWidth'(SkidDepth);
  assign buffer_read  = stored_q != '0 && skid_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      stored_q    <= '0;
      reading_q   <= 1'b0;
    end else begin
      if (buffer_write) write_ptr_q <= write_ptr_q + 1'b1;
      if (buffer_read) read_ptr_q <= read_ptr_q + 1'b1;
      stored_q  <= stored_q + credit_t'(buffer_write) - credit_t'(buffer_read);
      reading_q <= buffer_read;
    end
  end

  mrb_ram_1r1w #(
      .Width($bits(deq_out_t)),
      .Depth(BufferDepth)
  ) u_buffer (
      .clk         (clk),
      .read_enable (buffer_read),
      .read_addr   (read_ptr_q),
      .rdata       (buffer_rdata),
      .write_enable(buffer_write),
      .write_addr  (write_ptr_q),
      .wdata       (finished)
  );

  // Every read lands in the skid, popped or not, so the skid enables never
  // depend on out_ready. An empty skid passes the read data straight out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_count_q     <= '0;
      skid_write_ptr_q <= 1'b0;
      skid_read_ptr_q  <= 1'b0;
    end else begin
      skid_count_q <= skid_count_q + SkidCountWidth'(reading_q) - SkidCountWidth'(pop);
      if (reading_q) skid_write_ptr_q <= !skid_write_ptr_q;
      if (pop) skid_read_ptr_q <= !skid_read_ptr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (reading_q && !skid_write_ptr_q) skid_first_q <= buffer_rdata;
    if (reading_q && skid_write_ptr_q) skid_second_q <= buffer_rdata;
  end

  assign skid_head = skid_read_ptr_q ? skid_second_q : skid_first_q;
  assign out_valid = reading_q || skid_count_q != '0;
  assign out = skid_count_q == '0 ? buffer_rdata : skid_head;

`ifndef SYNTHESIS
  mrb_dequant_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid && $stable(
      in
  ));
  mrb_dequant_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out
  ));
  mrb_dequant_half_held :
  assert property (@(posedge clk) disable iff (!rst_n) second_half_q |-> in_valid && is_int4);
  mrb_dequant_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out.slot, out.seq, out.last, out.lanes}
  ));
  mrb_dequant_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy_q <= credit_t'(BufferDepth) &&
      occupancy_q == stored_q + credit_t'(reading_q) + credit_t'(skid_count_q) + credit_t'($countones(
      valid_q
  )));
  mrb_dequant_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading_q |-> skid_count_q < SkidCountWidth'(SkidDepth));
  mrb_dequant_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_write |-> stored_q != credit_t'(BufferDepth) || buffer_read);
  mrb_dequant_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out.lanes inside {
    7'd16, 7'd32, 7'd64
  });
`endif

endmodule

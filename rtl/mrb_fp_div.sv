module mrb_fp_div
  import mrb_pkg::*;
  import mrb_fp_pkg::*;
#(
    parameter int unsigned TagWidth = 1,
    localparam int unsigned Latency = 19
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  fp32_t               a,
    input  fp32_t               b,
    input  logic [TagWidth-1:0] in_tag,
    output logic                out_valid,
    output fp32_t               result,
    output logic [TagWidth-1:0] out_tag
);

  localparam int unsigned SigWidth = 24;
  localparam int unsigned LzWidth = $clog2(SigWidth + 1);
  localparam int unsigned DigitSteps = 13;
  localparam int unsigned QuotWidth = 2 * DigitSteps + 1;
  localparam int unsigned RemWidth = SigWidth + 2;
  localparam int unsigned RoundWidth = SigWidth + 1;
  localparam int unsigned ShiftWidth = $clog2(RoundWidth + 2);
  localparam int unsigned FrontStages = 3;
  localparam int unsigned BackStages = 3;
  localparam logic signed [10:0] ExpBias = 11'sd127;

  // biased exponent before rounding, with sign and headroom
  typedef logic signed [10:0] wide_exp_t;
  typedef logic [SigWidth-1:0] sig_t;
  typedef logic [RemWidth-1:0] rem_t;
  typedef logic [QuotWidth-1:0] quot_t;
  typedef logic [TagWidth-1:0] tag_t;

  typedef enum logic [1:0] {
    SpecNone,
    SpecNan,
    SpecInf,
    SpecZero
  } special_e;

  typedef struct packed {
    tag_t     tag;
    logic     sign;
    special_e special;
  } common_t;

  typedef struct packed {
    common_t            common;
    sig_t               dividend;
    sig_t               divisor;
    logic [LzWidth-1:0] dividend_lz;
    logic [LzWidth-1:0] divisor_lz;
    logic [7:0]         dividend_exp;
    logic [7:0]         divisor_exp;
  } unpack_t;

  typedef struct packed {
    common_t   common;
    sig_t      dividend;
    sig_t      divisor;
    wide_exp_t exponent;
  } norm_t;

  typedef struct packed {
    common_t   common;
    sig_t      divisor;
    rem_t      divisor3;
    rem_t      remainder;
    quot_t     quotient;
    wide_exp_t exponent;
  } step_t;

  typedef struct packed {
    common_t                common;
    logic [RoundWidth-1:0]  bits;
    logic                   sticky;
    wide_exp_t              exponent;
    logic [ShiftWidth-1:0]  shift;
  } align_t;

  typedef struct packed {
    common_t               common;
    logic [RoundWidth-1:0] bits;
    logic                  sticky;
    logic [7:0]            exp_field;
    logic                  overflow;
  } shifted_t;

  function automatic logic [LzWidth-1:0] leading_zeros(input sig_t value);
    logic [LzWidth-1:0] count;
    count = LzWidth'(SigWidth);
    for (int i = 0; i < SigWidth; i++) begin
      if (value[i]) count = LzWidth'(SigWidth - 1 - i);
    end
    return count;
  endfunction

  logic    [FrontStages-1:0] front_valid_q;
  logic    [ DigitSteps-1:0] step_valid_q;
  logic    [ BackStages-1:0] back_valid_q;
  unpack_t                   unpack_d;
  unpack_t                   unpack_q;
  norm_t                     norm_d;
  norm_t                     norm_q;
  step_t                     first_d;
  step_t                     step_q          [DigitSteps+1];
  align_t                    align_d;
  align_t                    align_q;
  shifted_t                  shifted_d;
  shifted_t                  shifted_q;
  fp32_t                     result_d;
  fp32_t                     result_q;
  tag_t                      tag_q;

  // unpack and specials
  always_comb begin
    logic a_nan;
    logic b_nan;
    logic a_inf;
    logic b_inf;
    logic a_zero;
    logic b_zero;
    a_nan = fp32_is_nan(a);
    b_nan = fp32_is_nan(b);
    a_inf = fp32_is_inf(a);
    b_inf = fp32_is_inf(b);
    a_zero = a[30:0] == '0;
    b_zero = b[30:0] == '0;
    unpack_d = '0;
    unpack_d.common.tag = in_tag;
    unpack_d.common.sign = a[31] ^ b[31];
    if (a_nan || b_nan || (a_inf && b_inf) || (a_zero && b_zero)) begin
      unpack_d.common.special = SpecNan;
    end else if (a_inf || b_zero) begin
      unpack_d.common.special = SpecInf;
    end else if (b_inf || a_zero) begin
      unpack_d.common.special = SpecZero;
    end else begin
      unpack_d.common.special = SpecNone;
    end
    unpack_d.dividend = {a[30:23] != '0, a[22:0]};
    unpack_d.divisor = {b[30:23] != '0, b[22:0]};
    unpack_d.dividend_lz = leading_zeros(unpack_d.dividend);
    unpack_d.divisor_lz = leading_zeros(unpack_d.divisor);
    unpack_d.dividend_exp = a[30:23] == '0 ? 8'd1 : a[30:23];
    unpack_d.divisor_exp = b[30:23] == '0 ? 8'd1 : b[30:23];
  end

  // normalize subnormal operands
  always_comb begin
    norm_d.common = unpack_q.common;
    norm_d.dividend = unpack_q.dividend << unpack_q.dividend_lz;
    norm_d.divisor = unpack_q.divisor << unpack_q.divisor_lz;
    norm_d.exponent = wide_exp_t'(unpack_q.dividend_exp) - wide_exp_t'(unpack_q.dividend_lz) -
        wide_exp_t'(unpack_q.divisor_exp) + wide_exp_t'(unpack_q.divisor_lz) + ExpBias;
  end

  // integer quotient bit and three times the divisor
  always_comb begin
    logic take;
    sig_t remainder;
    take = norm_q.dividend >= norm_q.divisor;
    remainder = take ? norm_q.dividend - norm_q.divisor : norm_q.dividend;
    first_d.common = norm_q.common;
    first_d.divisor = norm_q.divisor;
    first_d.divisor3 = rem_t'(norm_q.divisor) + {1'b0, norm_q.divisor, 1'b0};
    first_d.remainder = rem_t'(remainder);
    first_d.quotient = quot_t'(take);
    first_d.exponent = norm_q.exponent;
  end

  always_ff @(posedge clk) begin
    unpack_q   <= unpack_d;
    norm_q     <= norm_d;
    step_q[0]  <= first_d;
  end

  // radix-4 restoring steps, one per stage, all three multiples compared at once
  for (genvar step = 0; step < DigitSteps; step++) begin : g_step
    step_t next;

    always_comb begin
      logic [RemWidth:0] shifted;
      logic [RemWidth:0] less1;
      logic [RemWidth:0] less2;
      logic [RemWidth:0] less3;
      logic [       1:0] digit;
      shifted = {1'b0, step_q[step].remainder[RemWidth-3:0], 2'b00};
      less1 = shifted - (RemWidth + 1)'(step_q[step].divisor);
      less2 = shifted - (RemWidth + 1)'({step_q[step].divisor, 1'b0});
      less3 = shifted - (RemWidth + 1)'(step_q[step].divisor3);
      next = step_q[step];
      if (!less3[RemWidth]) begin
        digit = 2'd3;
        next.remainder = less3[RemWidth-1:0];
      end else if (!less2[RemWidth]) begin
        digit = 2'd2;
        next.remainder = less2[RemWidth-1:0];
      end else if (!less1[RemWidth]) begin
        digit = 2'd1;
        next.remainder = less1[RemWidth-1:0];
      end else begin
        digit = 2'd0;
        next.remainder = shifted[RemWidth-1:0];
      end
      next.quotient = {step_q[step].quotient[QuotWidth-3:0], digit};
    end

    always_ff @(posedge clk) begin
      step_q[step+1] <= next;
    end
  end

  // leading one, exponent and subnormal shift
  always_comb begin
    quot_t     quotient;
    logic      inexact;
    wide_exp_t exponent;
    wide_exp_t shift;
    quotient = step_q[DigitSteps].quotient;
    inexact = step_q[DigitSteps].remainder != '0;
    align_d.common = step_q[DigitSteps].common;
    if (quotient[QuotWidth-1]) begin
      align_d.bits = quotient[QuotWidth-1-:RoundWidth];
      align_d.sticky = quotient[1:0] != '0 || inexact;
      exponent = step_q[DigitSteps].exponent;
    end else begin
      align_d.bits = quotient[QuotWidth-2-:RoundWidth];
      align_d.sticky = quotient[0] || inexact;
      exponent = step_q[DigitSteps].exponent - 11'sd1;
    end
    shift = 11'sd1 - exponent;
    align_d.exponent = exponent;
    if (exponent > 11'sd0) begin
      align_d.shift = '0;
    end else if (shift > wide_exp_t'(RoundWidth + 1)) begin
      align_d.shift = ShiftWidth'(RoundWidth + 1);
    end else begin
      align_d.shift = ShiftWidth'(shift);
    end
  end

  // shift subnormal results, keeping what falls out as sticky
  always_comb begin
    logic [2*RoundWidth-1:0] window;
    window = {align_q.bits, {RoundWidth{1'b0}}} >> align_q.shift;
    shifted_d.common = align_q.common;
    shifted_d.bits = window[2*RoundWidth-1-:RoundWidth];
    shifted_d.sticky = align_q.sticky || window[RoundWidth-1:0] != '0;
    shifted_d.exp_field = align_q.shift != '0 ? 8'd0 : align_q.exponent[7:0];
    shifted_d.overflow = align_q.exponent >= 11'sd255;
  end

  // round to nearest even and pack, a carry into the exponent field is the right result
  always_comb begin
    logic        round_up;
    logic [30:0] magnitude;
    round_up = shifted_q.bits[0] && (shifted_q.sticky || shifted_q.bits[1]);
    magnitude = {shifted_q.exp_field, shifted_q.bits[RoundWidth-2:1]} + 31'(round_up);
    unique case (shifted_q.common.special)
      SpecNan: result_d = CanonicalNan;
      SpecInf: result_d = {shifted_q.common.sign, 8'hff, 23'h0};
      SpecZero: result_d = {shifted_q.common.sign, 31'h0};
      default: begin
        if (shifted_q.overflow) result_d = {shifted_q.common.sign, 8'hff, 23'h0};
        else result_d = {shifted_q.common.sign, magnitude};
      end
    endcase
  end

  always_ff @(posedge clk) begin
    align_q   <= align_d;
    shifted_q <= shifted_d;
    result_q  <= result_d;
    tag_q     <= shifted_q.common.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid_q <= '0;
      step_valid_q  <= '0;
      back_valid_q  <= '0;
    end else begin
      front_valid_q <= {front_valid_q[FrontStages-2:0], in_valid};
      step_valid_q  <= {step_valid_q[DigitSteps-2:0], front_valid_q[FrontStages-1]};
      back_valid_q  <= {back_valid_q[BackStages-2:0], step_valid_q[DigitSteps-1]};
    end
  end

  assign out_valid = back_valid_q[BackStages-1];
  assign result = result_q;
  assign out_tag = tag_q;

`ifndef SYNTHESIS
  mrb_fp_div_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      Latency == FrontStages + DigitSteps + BackStages);
  mrb_fp_div_operands_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown({a, b, in_tag}));
  mrb_fp_div_quotient_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid_q[DigitSteps-1] && step_q[DigitSteps].common.special == SpecNone |->
      step_q[DigitSteps].quotient[QuotWidth-1-:2] != 2'b00);
  mrb_fp_div_remainder_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid_q[DigitSteps-1] && step_q[DigitSteps].common.special == SpecNone |->
      step_q[DigitSteps].remainder < rem_t'(step_q[DigitSteps].divisor));
`endif

endmodule

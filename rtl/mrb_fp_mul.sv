module mrb_fp_mul
  import mrb_pkg::*;
  import mrb_fp_pkg::*;
(
    input  logic  clk,
    input  logic  enable,
    input  fp32_t a,
    input  fp32_t b,
    output fp32_t product
);

  localparam int unsigned SigWidth = 24;
  localparam int unsigned HalfWidth = SigWidth / 2;
  localparam int unsigned PartWidth = SigWidth + HalfWidth;
  localparam int unsigned ProdWidth = 2 * SigWidth;
  localparam int unsigned ShiftWidth = $clog2(ProdWidth + 2);

  // biased exponents before rounding need a sign and headroom above 255
  typedef logic signed [9:0] wide_exp_t;
  typedef logic [SigWidth-1:0] sig_t;
  typedef logic [ProdWidth-1:0] prod_t;

  typedef struct packed {
    logic  special;
    fp32_t special_value;
    logic  sign;
  } common_t;

  typedef struct packed {
    common_t               common;
    logic [PartWidth-1:0]  part_low;
    logic [PartWidth-1:0]  part_high;
    wide_exp_t             exponent;
    logic [ShiftWidth-1:0] lead;
  } partial_t;

  typedef struct packed {
    common_t               common;
    prod_t                 total;
    wide_exp_t             exponent;
    logic [ShiftWidth-1:0] right;
  } shifted_t;

  function automatic logic [ShiftWidth-1:0] leading_zeros(input sig_t value);
    logic [ShiftWidth-1:0] count;
    count = ShiftWidth'(SigWidth);
    for (int i = 0; i < SigWidth; i++) begin
      if (value[i]) count = ShiftWidth'(SigWidth - 1 - i);
    end
    return count;
  endfunction

  partial_t partial_d, partial_q;
  shifted_t shifted_d, shifted_q;
  fp32_t product_d, product_q;

  // unpack, specials, split product
  always_comb begin
    sig_t a_sig;
    sig_t b_sig;
    logic a_zero;
    logic b_zero;
    logic [7:0] a_exp;
    logic [7:0] b_exp;
    a_sig = {a[30:23] != '0, a[22:0]};
    b_sig = {b[30:23] != '0, b[22:0]};
    a_zero = a[30:0] == '0;
    b_zero = b[30:0] == '0;
    a_exp = a[30:23] == '0 ? 8'd1 : a[30:23];
    b_exp = b[30:23] == '0 ? 8'd1 : b[30:23];

    partial_d.common.sign = a[31] ^ b[31];
    partial_d.common.special = 1'b1;
    partial_d.common.special_value = CanonicalNan;
    if (fp32_is_nan(
            a
        ) || fp32_is_nan(
            b
        ) || (fp32_is_inf(
            a
        ) && b_zero) || (fp32_is_inf(
            b
        ) && a_zero)) begin
      partial_d.common.special_value = CanonicalNan;
    end else if (fp32_is_inf(a) || fp32_is_inf(b)) begin
      partial_d.common.special_value = {a[31] ^ b[31], 8'hff, 23'h0};
    end else if (a_zero || b_zero) begin
      partial_d.common.special_value = {a[31] ^ b[31], 31'h0};
    end else begin
      partial_d.common.special = 1'b0;
    end

    partial_d.part_low = a_sig * b_sig[HalfWidth-1:0];
    partial_d.part_high = a_sig * b_sig[SigWidth-1:HalfWidth];
    partial_d.exponent = wide_exp_t'(a_exp) + wide_exp_t'(b_exp) - wide_exp_t'(Fp32Bias);
    partial_d.lead = leading_zeros(a_sig) + leading_zeros(b_sig);
  end

  // sum the halves, normalize left as far as the exponent allows
  always_comb begin
    prod_t                      total;
    wide_exp_t                  room;
    logic      [ShiftWidth-1:0] left;
    total = prod_t'(partial_q.part_low) + (prod_t'(partial_q.part_high) << HalfWidth);
    room  = partial_q.exponent - wide_exp_t'(1);
    if (room < 0) begin
      left = '0;
    end else if (room < wide_exp_t'(partial_q.lead)) begin
      left = ShiftWidth'(room);
    end else begin
      left = partial_q.lead;
    end
    shifted_d.common = partial_q.common;
    shifted_d.total  = total << left;
    if (room < 0) begin
      shifted_d.exponent = wide_exp_t'(1);
      shifted_d.right = -room > wide_exp_t'(ProdWidth + 1) ? ShiftWidth'(ProdWidth + 1)
                                                           : ShiftWidth'(-room);
    end else begin
      shifted_d.exponent = partial_q.exponent - wide_exp_t'(left);
      shifted_d.right = '0;
    end
  end

  // shift tiny results right, round to nearest even, pack
  always_comb begin
    logic      [2*ProdWidth-1:0] window;
    prod_t                       total;
    logic                        dropped;
    sig_t                        mantissa;
    logic                        guard;
    logic                        sticky;
    logic                        round_up;
    wide_exp_t                   exponent;
    window  = {shifted_q.total, ProdWidth'(0)} >> shifted_q.right;
    total   = window[2*ProdWidth-1:ProdWidth];
    dropped = window[ProdWidth-1:0] != '0;
    if (total[ProdWidth-1]) begin
      mantissa = total[ProdWidth-1-:SigWidth];
      guard = total[SigWidth-1];
      sticky = total[SigWidth-2:0] != '0 || dropped;
      exponent = shifted_q.exponent + wide_exp_t'(1);
    end else begin
      mantissa = total[ProdWidth-2-:SigWidth];
      guard = total[SigWidth-2];
      sticky = total[SigWidth-3:0] != '0 || dropped;
      exponent = mantissa[SigWidth-1] ? shifted_q.exponent : wide_exp_t'(0);
    end
    round_up = guard && (sticky || mantissa[0]);
    if (shifted_q.common.special) begin
      product_d = shifted_q.common.special_value;
    end else if (exponent >= wide_exp_t'(255)) begin
      product_d = {shifted_q.common.sign, 8'hff, 23'h0};
    end else begin
      product_d = {shifted_q.common.sign, {exponent[7:0], mantissa[SigWidth-2:0]} + 31'(round_up)};
    end
  end

  // datapath registers carry no reset
  always_ff @(posedge clk) begin
    if (enable) begin
      partial_q <= partial_d;
      shifted_q <= shifted_d;
      product_q <= product_d;
    end
  end

  assign product = product_q;

`ifndef SYNTHESIS
  // the datapath has no reset, so the check waits until every stage has been loaded once
  int unsigned loaded_stages;

  initial loaded_stages = 0;

  always @(posedge clk) begin
    if (enable && loaded_stages < FpMulStages) loaded_stages <= loaded_stages + 1;
  end

  mrb_fp_mul_nan_canonical :
  assert property (@(posedge clk) loaded_stages == FpMulStages && fp32_is_nan(
      product
  ) |-> product == CanonicalNan);
`endif

endmodule

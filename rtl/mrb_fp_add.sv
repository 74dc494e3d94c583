module mrb_fp_add
  import mrb_pkg::*;
  import mrb_fp_pkg::*;
(
    input  logic  clk,
    input  logic  enable,
    input  fp32_t a,
    input  fp32_t b,
    output fp32_t sum
);

  localparam int unsigned SigWidth = 24;
  localparam int unsigned ExtWidth = SigWidth + 3;
  localparam int unsigned LeadWidth = $clog2(ExtWidth + 1);

  typedef logic [7:0] exp_t;
  typedef logic [SigWidth-1:0] sig_t;
  typedef logic [ExtWidth-1:0] ext_t;

  typedef struct packed {
    logic  special;
    fp32_t special_value;
    logic  zero_sign;
    logic  sign;
  } common_t;

  typedef struct packed {
    common_t common;
    logic    subtract;
    exp_t    exponent;
    sig_t    greater;
    sig_t    lesser;
    exp_t    distance;
  } unpacked_t;

  typedef struct packed {
    common_t common;
    logic    subtract;
    exp_t    exponent;
    sig_t    greater;
    ext_t    aligned;
  } aligned_t;

  typedef struct packed {
    common_t           common;
    exp_t              exponent;
    logic [ExtWidth:0] total;
  } summed_t;

  typedef struct packed {
    common_t    common;
    logic       zero;
    logic [8:0] exponent;
    ext_t       mantissa;
  } normal_t;

  function automatic logic [LeadWidth-1:0] leading_zeros(input ext_t value);
    logic [LeadWidth-1:0] count;
    count = LeadWidth'(ExtWidth);
    for (int i = 0; i < ExtWidth; i++) begin
      if (value[i]) count = LeadWidth'(ExtWidth - 1 - i);
    end
    return count;
  endfunction

  unpacked_t unpacked_d, unpacked_q;
  aligned_t aligned_d, aligned_q;
  summed_t summed_d, summed_q;
  normal_t normal_d, normal_q;
  fp32_t sum_d, sum_q;

  // unpack, order by magnitude, specials
  always_comb begin
    logic a_greater;
    fp32_t greater_op;
    logic [30:0] lesser_op;
    exp_t greater_exp;
    exp_t lesser_exp;
    a_greater = a[30:0] >= b[30:0];
    greater_op = a_greater ? a : b;
    lesser_op = a_greater ? b[30:0] : a[30:0];
    greater_exp = greater_op[30:23] == '0 ? 8'd1 : greater_op[30:23];
    lesser_exp = lesser_op[30:23] == '0 ? 8'd1 : lesser_op[30:23];

    unpacked_d.common.special = 1'b0;
    unpacked_d.common.special_value = CanonicalNan;
    if (fp32_is_nan(
            a
        ) || fp32_is_nan(
            b
        ) || (fp32_is_inf(
            a
        ) && fp32_is_inf(
            b
        ) && a[31] != b[31])) begin
      unpacked_d.common.special = 1'b1;
    end else if (fp32_is_inf(greater_op)) begin
      unpacked_d.common.special = 1'b1;
      unpacked_d.common.special_value = greater_op;
    end
    unpacked_d.common.zero_sign = a[31] && b[31];
    unpacked_d.common.sign = greater_op[31];
    unpacked_d.subtract = a[31] != b[31];
    unpacked_d.exponent = greater_exp;
    unpacked_d.greater = {greater_op[30:23] != '0, greater_op[22:0]};
    unpacked_d.lesser = {lesser_op[30:23] != '0, lesser_op[22:0]};
    unpacked_d.distance = greater_exp - lesser_exp;
  end

  // align the smaller operand, shifted-out bits fold into sticky
  always_comb begin
    logic [2*ExtWidth-1:0] window;
    window = {unpacked_q.lesser, 3'b000, ExtWidth'(0)} >> unpacked_q.distance;
    aligned_d.common = unpacked_q.common;
    aligned_d.subtract = unpacked_q.subtract;
    aligned_d.exponent = unpacked_q.exponent;
    aligned_d.greater = unpacked_q.greater;
    if (unpacked_q.distance >= 8'(ExtWidth)) begin
      aligned_d.aligned = {(ExtWidth - 1)'(0), unpacked_q.lesser != '0};
    end else begin
      aligned_d.aligned = window[2*ExtWidth-1:ExtWidth];
      aligned_d.aligned[0] = window[ExtWidth] || window[0+:ExtWidth] != '0;
    end
  end

  // add or subtract
  always_comb begin
    logic [ExtWidth:0] greater_ext;
    greater_ext = {1'b0, aligned_q.greater, 3'b000};
    summed_d.common = aligned_q.common;
    summed_d.exponent = aligned_q.exponent;
    summed_d.total = aligned_q.subtract ? greater_ext - {1'b0, aligned_q.aligned}
                                        : greater_ext + {1'b0, aligned_q.aligned};
  end

  // normalize, never below the smallest exponent
  always_comb begin
    logic [LeadWidth-1:0] lead;
    logic [          7:0] limit;
    logic [          7:0] shift;
    ext_t                 shifted;
    lead = leading_zeros(summed_q.total[ExtWidth-1:0]);
    limit = summed_q.exponent - 8'd1;
    shift = 8'(lead) < limit ? 8'(lead) : limit;
    shifted = summed_q.total[ExtWidth-1:0] << shift;
    normal_d.common = summed_q.common;
    normal_d.zero = summed_q.total == '0;
    if (summed_q.total[ExtWidth]) begin
      normal_d.mantissa = {summed_q.total[ExtWidth:2], summed_q.total[1] | summed_q.total[0]};
      normal_d.exponent = {1'b0, summed_q.exponent} + 9'd1;
    end else begin
      normal_d.mantissa = shifted;
      normal_d.exponent = shifted[ExtWidth-1] ? {1'b0, summed_q.exponent - shift} : 9'd0;
    end
  end

  // round to nearest even and pack
  always_comb begin
    logic round_up;
    round_up = normal_q.mantissa[2] && (normal_q.mantissa[1] || normal_q.mantissa[0] ||
                                         normal_q.mantissa[3]);
    if (normal_q.common.special) begin
      sum_d = normal_q.common.special_value;
    end else if (normal_q.zero) begin
      sum_d = {normal_q.common.zero_sign, 31'h0};
    end else if (normal_q.exponent >= 9'd255) begin
      sum_d = {normal_q.common.sign, 8'hff, 23'h0};
    end else begin
      sum_d = {
        normal_q.common.sign,
        {normal_q.exponent[7:0], normal_q.mantissa[ExtWidth-2:3]} + 31'(round_up)
      };
    end
  end

  // datapath registers carry no reset
  always_ff @(posedge clk) begin
    if (enable) begin
      unpacked_q <= unpacked_d;
      aligned_q <= aligned_d;
      summed_q <= summed_d;
      normal_q <= normal_d;
      sum_q <= sum_d;
    end
  end

  assign sum = sum_q;

`ifndef SYNTHESIS
  // the datapath has no reset, so the check waits until every stage has been loaded once
  int unsigned loaded_stages;

  initial loaded_stages = 0;

  always @(posedge clk) begin
    if (enable && loaded_stages < FpAddStages) loaded_stages <= loaded_stages + 1;
  end

  mrb_fp_add_nan_canonical :
  assert property (@(posedge clk) loaded_stages == FpAddStages && fp32_is_nan(
      sum
  ) |-> sum == CanonicalNan);
`endif

endmodule

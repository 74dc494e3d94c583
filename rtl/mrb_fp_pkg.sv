package mrb_fp_pkg;

  import mrb_pkg::fp32_t;
  import mrb_pkg::fp16_t;

  localparam fp32_t CanonicalNan = 32'h7fc0_0000;
  localparam fp16_t CanonicalNanBf16 = 16'h7fc0;
  localparam fp16_t CanonicalNanFp16 = 16'h7e00;
  localparam int unsigned Fp32Bias = 127;
  localparam int unsigned Fp16ExpWidth = 5;
  localparam int unsigned Fp16FracWidth = 10;

  function automatic logic fp32_is_nan(input fp32_t value);
    return (value & 32'h7fff_ffff) > 32'h7f80_0000;
  endfunction

  function automatic logic fp32_is_inf(input fp32_t value);
    return (value & 32'h7fff_ffff) == 32'h7f80_0000;
  endfunction

  function automatic fp32_t bf16_to_fp32(input fp16_t value);
    return {value, 16'h0000};
  endfunction

  // exact widening, subnormal inputs are normalized
  function automatic fp32_t fp16_to_fp32(input fp16_t value);
    logic                      sign;
    logic  [ Fp16ExpWidth-1:0] exponent;
    logic  [Fp16FracWidth-1:0] fraction;
    logic  [Fp16FracWidth-1:0] shifted;
    logic  [              3:0] lead;
    fp32_t                     result;
    sign = value[15];
    exponent = value[14:10];
    fraction = value[9:0];
    lead = '0;
    for (int i = 0; i < Fp16FracWidth; i++) begin
      if (fraction[i]) lead = 4'(i);
    end
    shifted = fraction << (4'(Fp16FracWidth) - lead);
    if (exponent == '1) begin
      result = fraction == '0 ? {sign, 8'hff, 23'h0} : CanonicalNan;
    end else if (exponent == '0) begin
      if (fraction == '0) begin
        result = {sign, 31'h0};
      end else begin
        // value is fraction * 2^-24, so the leading one at bit lead has exponent lead - 24
        result = {sign, 8'(8'd103 + 8'(lead)), shifted, 13'h0};
      end
    end else begin
      result = {sign, 8'(exponent) + 8'd112, fraction, 13'h0};
    end
    return result;
  endfunction

  function automatic fp16_t fp32_to_bf16(input fp32_t value);
    logic round_up;
    if (fp32_is_nan(value)) return CanonicalNanBf16;
    round_up = value[15] && (value[14:0] != '0 || value[16]);
    return value[31:16] + 16'(round_up);
  endfunction

  function automatic fp16_t fp32_to_fp16(input fp32_t value);
    logic                     sign;
    logic [              7:0] exponent;
    logic [             23:0] significand;
    logic [              7:0] shift;
    logic [             49:0] window;
    logic                     guard;
    logic                     sticky;
    logic                     round_up;
    logic [ Fp16ExpWidth-1:0] exp_field;
    logic [Fp16FracWidth-1:0] frac_field;
    sign = value[31];
    exponent = value[30:23];
    significand = {exponent != '0, value[22:0]};
    if (fp32_is_nan(value)) return CanonicalNanFp16;
    if (exponent == 8'hff || exponent > 8'd142) return {sign, 5'h1f, 10'h0};
    if (exponent > 8'd112) begin
      exp_field = 5'(exponent - 8'd112);
      frac_field = value[22:13];
      guard = value[12];
      sticky = value[11:0] != '0;
    end else begin
      // subnormal result in units of 2^-24, the shift is at least 14
      shift = 8'd112 - (exponent == '0 ? 8'd1 : exponent);
      if (shift > 8'd26) shift = 8'd26;
      window = {significand, 26'h0} >> shift;
      exp_field = '0;
      frac_field = window[49:40];
      guard = window[39];
      sticky = window[38:0] != '0;
    end
    round_up = guard && (sticky || frac_field[0]);
    return {sign, {exp_field, frac_field} + 15'(round_up)};
  endfunction

  // IEEE maximum, NaN propagating, +0 above -0
  function automatic fp32_t fp32_max(input fp32_t a, input fp32_t b);
    logic [31:0] key_a;
    logic [31:0] key_b;
    if (fp32_is_nan(a) || fp32_is_nan(b)) return CanonicalNan;
    key_a = a[31] ? ~a : {1'b1, a[30:0]};
    key_b = b[31] ? ~b : {1'b1, b[30:0]};
    return key_a >= key_b ? a : b;
  endfunction

endpackage

package mrb_tb_fp_pkg;

  // exact binary32 to double
  function automatic real fp32_to_real(input logic [31:0] bits);
    logic [63:0] wide;
    int unsigned exponent;
    logic [22:0] fraction;
    real magnitude;
    exponent = int'(bits[30:23]);
    fraction = bits[22:0];
    if (exponent == 255) begin
      wide = fraction != 0 ? 64'h7ff8_0000_0000_0000 : {bits[31], 11'h7ff, 52'h0};
      return $bitstoreal(wide);
    end
    if (exponent == 0) begin
      magnitude = real'(fraction) * pow2(-149);
      return bits[31] ? -magnitude : magnitude;
    end
    wide = {bits[31], 11'(exponent - 127 + 1023), fraction, 29'h0};
    return $bitstoreal(wide);
  endfunction

  function automatic real pow2(input int power);
    logic [63:0] wide;
    wide = {1'b0, 11'(1023 + power), 52'h0};
    return $bitstoreal(wide);
  endfunction

  function automatic real fp16_to_real(input logic [15:0] bits);
    int unsigned exponent;
    real magnitude;
    exponent = int'(bits[14:10]);
    if (exponent == 31) begin
      logic [63:0] wide;
      wide = bits[9:0] != 0 ? 64'h7ff8_0000_0000_0000 : {bits[15], 11'h7ff, 52'h0};
      return $bitstoreal(wide);
    end
    if (exponent == 0) magnitude = real'(bits[9:0]) * pow2(-24);
    else magnitude = real'(1024 + int'(bits[9:0])) * pow2(int'(exponent) - 25);
    return bits[15] ? -magnitude : magnitude;
  endfunction

  // double to a binary format of ebits and fbits, round to nearest even
  function automatic logic [31:0] real_to_float(input real value, input int ebits, input int fbits);
    logic [63:0] wide;
    logic sign;
    int exponent;
    logic [52:0] significand;
    int shift;
    int max_exp;
    int bias;
    longint unsigned kept;
    longint unsigned rest;
    longint unsigned half;
    longint unsigned result;
    wide = $realtobits(value);
    sign = wide[63];
    bias = (1 << (ebits - 1)) - 1;
    max_exp = (1 << ebits) - 1;
    if (wide[62:52] == 11'h7ff) begin
      if (wide[51:0] != 0) return 32'((longint'(max_exp) << fbits) | (longint'(1) << (fbits - 1)));
      return 32'((longint'(sign) << (ebits + fbits)) | (longint'(max_exp) << fbits));
    end
    if (wide[62:52] == 0) return 32'(longint'(sign) << (ebits + fbits));
    exponent = int'(wide[62:52]) - 1023;
    significand = {1'b1, wide[51:0]};
    shift = 52 - fbits;
    if (exponent < 1 - bias) shift = shift + (1 - bias - exponent);
    if (shift > 60) begin
      result = 0;
    end else begin
      kept = 64'(significand) >> shift;
      rest = 64'(significand) & ((64'd1 << shift) - 1);
      half = 64'd1 << (shift - 1);
      if (rest > half || (rest == half && kept[0])) kept = kept + 1;
      if (exponent < 1 - bias) result = kept;
      else result = (longint'(exponent + bias - 1) << fbits) + kept;
    end
    if (result >= (longint'(max_exp) << fbits)) result = longint'(max_exp) << fbits;
    return 32'((longint'(sign) << (ebits + fbits)) | result);
  endfunction

  function automatic logic [31:0] real_to_fp32(input real value);
    return real_to_float(value, 8, 23);
  endfunction

  function automatic logic [15:0] real_to_bf16(input real value);
    return 16'(real_to_float(value, 8, 7));
  endfunction

  function automatic logic [15:0] real_to_fp16(input real value);
    return 16'(real_to_float(value, 5, 10));
  endfunction

  function automatic logic is_nan32(input logic [31:0] bits);
    return bits[30:23] == 8'hff && bits[22:0] != 0;
  endfunction

  // binary32 arithmetic, one rounding each
  function automatic logic [31:0] fp32_mul(input logic [31:0] a, input logic [31:0] b);
    if (is_nan32(a) || is_nan32(b)) return 32'h7fc0_0000;
    return real_to_fp32(fp32_to_real(a) * fp32_to_real(b));
  endfunction

  function automatic logic [31:0] fp32_max(input logic [31:0] a, input logic [31:0] b);
    real x;
    real y;
    if (is_nan32(a) || is_nan32(b)) return 32'h7fc0_0000;
    x = fp32_to_real(a);
    y = fp32_to_real(b);
    if (x > y) return a;
    if (y > x) return b;
    return a[31] ? b : a;
  endfunction

endpackage

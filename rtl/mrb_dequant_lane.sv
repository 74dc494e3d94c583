module mrb_dequant_lane
  import mrb_pkg::*;
  import mrb_fp_pkg::*;
(
    input logic clk,
    input row_fmt_e fmt,
    input logic [7:0] quant,
    input fp32_t word,
    input logic [10:0] scale_sig,
    input logic scale_sign,
    input logic [4:0] scale_exponent,
    input logic scale_infinite,
    input logic scale_nan,
    input fp32_t bias,
    output fp32_t result
);

  localparam int unsigned ProductWidth = 19;

  typedef logic [ProductWidth-1:0] product_t;

  typedef struct packed {
    logic     quant;
    fp32_t    value;
    logic     sign;
    product_t magnitude;
  } lane_t;

  function automatic logic [4:0] leading_one(input product_t value);
    logic [4:0] position;
    position = '0;
    for (int i = 0; i < ProductWidth; i++) begin
      if (value[i]) position = 5'(i);
    end
    return position;
  endfunction

  lane_t lane_d;
  lane_t lane_q;
  fp32_t addend_a_d;
  fp32_t addend_b_d;
  fp32_t addend_a_q;
  fp32_t addend_b_q;

  // integer product, or the float element widened
  always_comb begin
    logic [7:0] quant_magnitude;
    quant_magnitude = quant[7] ? 8'(-quant) : quant;

    lane_d.quant = fmt_is_quant(fmt);
    lane_d.sign = quant[7] ^ scale_sign;
    lane_d.magnitude = ProductWidth'(quant_magnitude) * ProductWidth'(scale_sig);
    case (fmt)
      FmtFp32: lane_d.value = word;
      FmtBf16: lane_d.value = bf16_to_fp32(word[15:0]);
      FmtFp16: lane_d.value = fp16_to_fp32(word[15:0]);
      default: lane_d.value = '0;
    endcase
  end

  // normalize the exact product, other formats add -0
  always_comb begin
    logic [ 4:0] lead;
    logic [ 7:0] exponent;
    logic [22:0] fraction;
    lead = leading_one(lane_q.magnitude);
    // the product is magnitude * 2^(scale exponent - 25), never subnormal in binary32
    exponent = 8'(lead) + 8'(scale_exponent) + 8'd102;
    fraction = 23'({lane_q.magnitude, 23'h0} >> lead);
    if (!lane_q.quant) begin
      addend_a_d = lane_q.value;
      addend_b_d = {1'b1, 31'h0};
    end else begin
      if (scale_nan || (scale_infinite && lane_q.magnitude == '0)) begin
        addend_a_d = CanonicalNan;
      end else if (scale_infinite) begin
        addend_a_d = {lane_q.sign, 8'hff, 23'h0};
      end else if (lane_q.magnitude == '0) begin
        addend_a_d = {lane_q.sign, 31'h0};
      end else begin
        addend_a_d = {lane_q.sign, exponent, fraction};
      end
      addend_b_d = bias;
    end
  end

  always_ff @(posedge clk) begin
    lane_q <= lane_d;
    addend_a_q <= addend_a_d;
    addend_b_q <= addend_b_d;
  end

  mrb_fp_add u_add (
      .clk   (clk),
      .enable(1'b1),
      .a     (addend_a_q),
      .b     (addend_b_q),
      .sum   (result)
  );

endmodule

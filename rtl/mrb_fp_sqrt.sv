module mrb_fp_sqrt
  import mrb_pkg::*;
  import mrb_fp_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    input  fp32_t radicand,
    input  tag_t  in_tag,
    output logic  out_valid,
    output fp32_t root,
    output tag_t  out_tag
);

  // 24 result bits and a guard bit, one bit per stage
  localparam int unsigned RootBits = 25;
  localparam int unsigned RadWidth = 2 * RootBits;
  localparam int unsigned RemWidth = RootBits + 4;
  localparam int unsigned Stages = RootBits + 2;

  typedef logic [RootBits-1:0] root_bits_t;
  typedef logic [RadWidth-1:0] rad_t;
  typedef logic [RemWidth-1:0] rem_t;

  typedef struct packed {
    logic       special;
    fp32_t      special_value;
    logic [7:0] exponent;
  } head_t;

  typedef struct packed {
    head_t      head;
    rad_t       rest;
    rem_t       remainder;
    root_bits_t partial;
    tag_t       tag;
  } step_t;

  typedef struct packed {
    head_t      head;
    root_bits_t partial;
    logic       sticky;
    tag_t       tag;
  } final_t;

  function automatic logic [4:0] leading_zeros(input logic [22:0] fraction);
    logic [4:0] count;
    count = 5'd23;
    for (int i = 0; i < 23; i++) begin
      if (fraction[i]) count = 5'(22 - i);
    end
    return count;
  endfunction

  logic [Stages-1:0] valid_q;
  step_t first;
  step_t [RootBits-1:0] step_q;
  final_t final_q;
  fp32_t root_q;
  tag_t tag_q;

  // unpack, normalize subnormals, make the exponent even
  always_comb begin
    logic signed [9:0] exponent;
    logic [23:0] significand;
    logic [4:0] shift;
    logic [24:0] scaled;
    shift = leading_zeros(radicand[22:0]);
    if (radicand[30:23] == '0) begin
      significand = {1'b0, radicand[22:0]} << (shift + 5'd1);
      exponent = -10'sd127 - 10'($signed({5'b0, shift}));
    end else begin
      significand = {1'b1, radicand[22:0]};
      exponent = 10'($signed({2'b00, radicand[30:23]})) - 10'sd127;
    end
    scaled = exponent[0] ? {significand, 1'b0} : {1'b0, significand};
    first.head.special = 1'b1;
    first.head.special_value = CanonicalNan;
    first.head.exponent = 8'(10'(exponent >>> 1) + 10'd127);
    if (fp32_is_nan(radicand)) begin
      first.head.special_value = CanonicalNan;
    end else if (radicand[30:0] == '0) begin
      first.head.special_value = radicand;
    end else if (radicand[31]) begin
      first.head.special_value = CanonicalNan;
    end else if (fp32_is_inf(radicand)) begin
      first.head.special_value = radicand;
    end else begin
      first.head.special = 1'b0;
    end
    first.rest = {scaled, 25'h0};
    first.remainder = '0;
    first.partial = '0;
    first.tag = in_tag;
  end

  // one root bit per stage, restoring
  for (genvar s = 0; s < RootBits; s++) begin : g_step
    step_t current;
    step_t next;

    if (s == 0) begin : g_first
      assign current = first;
    end else begin : g_later
      assign current = step_q[s-1];
    end

    always_comb begin
      rem_t trial;
      rem_t brought;
      brought = {current.remainder[RemWidth-3:0], current.rest[RadWidth-1-:2]};
      trial = brought - rem_t'({current.partial[RootBits-2:0], 2'b01});
      next = current;
      next.rest = current.rest << 2;
      if (!trial[RemWidth-1]) begin
        next.remainder = trial;
        next.partial = {current.partial[RootBits-2:0], 1'b1};
      end else begin
        next.remainder = brought;
        next.partial = {current.partial[RootBits-2:0], 1'b0};
      end
    end

    always_ff @(posedge clk) begin
      step_q[s] <= next;
    end
  end

  // round to nearest even and pack; the root of a binary32 is never a tie
  always_ff @(posedge clk) begin
    final_q.head <= step_q[RootBits-1].head;
    final_q.partial <= step_q[RootBits-1].partial;
    final_q.sticky <= step_q[RootBits-1].remainder != '0;
    final_q.tag <= step_q[RootBits-1].tag;
  end

  always_ff @(posedge clk) begin
    logic round_up;
    round_up = final_q.partial[0] && (final_q.sticky || final_q.partial[1]);
    if (final_q.head.special) begin
      root_q <= final_q.head.special_value;
    end else begin
      root_q <= {1'b0, {final_q.head.exponent, final_q.partial[RootBits-2:1]} + 31'(round_up)};
    end
    tag_q <= final_q.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[Stages-1];
  assign root = root_q;
  assign out_tag = tag_q;

`ifndef SYNTHESIS
  mrb_fp_sqrt_nan_canonical :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && fp32_is_nan(
      root
  ) |-> root == CanonicalNan);
  mrb_fp_sqrt_sign :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && root[31] |-> root == 32'h8000_0000);
`endif

endmodule

module mrb_optim_elem
  import mrb_pkg::*;
  import mrb_fp_pkg::*;
  import mrb_optim_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_valid,
    input  group_t      in_grad,
    input  group_t      in_weight,
    input  fp32_t       in_factor,
    input  row_fmt_e    in_fmt,
    input  logic [31:0] in_seed,
    input  logic [31:0] in_row_hash,
    input  elem_idx_t   in_first_elem,
    input  tag_t        in_tag,
    output logic        out_valid,
    output group_t      out_value,
    output tag_t        out_tag
);

  localparam int unsigned Latency = FpMulStages + FpAddStages + 1;
  localparam int unsigned RandomDelay = Latency - 2;

  typedef struct packed {
    row_fmt_e fmt;
    tag_t     tag;
  } side_t;

  logic [Latency-2:0] valid_q;
  side_t side_q[Latency-1];
  group_t weight_q[FpMulStages];
  group_t product;
  group_t difference;
  logic [GroupLanes-1:0][31:0] hash_q;
  logic [GroupLanes-1:0][15:0] random_q[RandomDelay];
  group_t value_q;
  tag_t tag_q;
  logic out_valid_q;

  // u = f * g, then w - u
  for (genvar i = 0; i < GroupLanes; i++) begin : g_lane
    mrb_fp_mul u_mul (
        .clk    (clk),
        .enable (1'b1),
        .a      (in_factor),
        .b      (in_grad[i]),
        .product(product[i])
    );

    mrb_fp_add u_add (
        .clk   (clk),
        .enable(1'b1),
        .a     (weight_q[FpMulStages-1][i]),
        .b     ({~product[i][31], product[i][30:0]}),
        .sum   (difference[i])
    );
  end

  // element random numbers, ready for the rounding stage
  always_ff @(posedge clk) begin
    for (int i = 0; i < GroupLanes; i++) begin
      hash_q[i] <= in_seed ^ in_row_hash ^ (32'(in_first_elem + elem_idx_t'(i)) * ElemHashFactor);
    end
    for (int i = 0; i < GroupLanes; i++) random_q[0][i] <= element_random(hash_q[i]);
    for (int s = 1; s < RandomDelay; s++) random_q[s] <= random_q[s-1];
  end

  always_ff @(posedge clk) begin
    weight_q[0] <= in_weight;
    for (int s = 1; s < FpMulStages; s++) weight_q[s] <= weight_q[s-1];
    side_q[0] <= '{fmt: in_fmt, tag: in_tag};
    for (int s = 1; s < Latency - 1; s++) side_q[s] <= side_q[s-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= '0;
      out_valid_q <= 1'b0;
    end else begin
      valid_q     <= {valid_q[Latency-3:0], in_valid};
      out_valid_q <= valid_q[Latency-2];
    end
  end

  // round to the row format
  always_ff @(posedge clk) begin
    for (int i = 0; i < GroupLanes; i++) begin
      fp32_t       x;
      logic [14:0] rounded;
      x = difference[i];
      rounded = 15'((x[30:0] + 31'(random_q[RandomDelay-1][i])) >> 16);
      case (side_q[Latency-2].fmt)
        FmtBf16: value_q[i] <= {16'h0, fp32_is_nan(x) ? CanonicalNanBf16 : {x[31], rounded}};
        FmtFp16: value_q[i] <= {16'h0, fp32_to_fp16(x)};
        default: value_q[i] <= x;
      endcase
    end
    tag_q <= side_q[Latency-2].tag;
  end

  assign out_valid = out_valid_q;
  assign out_value = value_q;
  assign out_tag   = tag_q;

`ifndef SYNTHESIS
  initial begin
    assert (RandomDelay >= 1)
    else $fatal(1, "mrb_optim_elem: pipeline too short for the random numbers");
  end
`endif

endmodule

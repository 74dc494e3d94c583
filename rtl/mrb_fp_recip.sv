module mrb_fp_recip
  import mrb_pkg::*;
#(
    parameter int unsigned CountWidth = SeqWidth + 1,
    parameter int unsigned TagWidth = 1,
    localparam int unsigned Latency = 21
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  logic [CountWidth-1:0] count,
    input  logic [  TagWidth-1:0] in_tag,
    output logic                  out_valid,
    output fp32_t                 result,
    output logic [  TagWidth-1:0] out_tag
);

  localparam int unsigned ShiftWidth = $clog2(CountWidth + 1);
  localparam int unsigned DivLatency = 19;
  localparam fp32_t One = 32'h3f80_0000;
  localparam fp32_t Infinity = 32'h7f80_0000;
  localparam logic [7:0] ExpBias = 8'd127;

  typedef logic [CountWidth-1:0] count_t;

  logic   [         1:0] valid_q;
  count_t                count_q;
  fp32_t                 divisor_q;
  logic   [TagWidth-1:0] tag_q       [2];
  logic   [ShiftWidth-1:0] bit_length;
  count_t                normalized;
  fp32_t                 divisor;

  // exact binary32 of the count, the divisor of an empty bag is infinity so its scale is zero
  always_comb begin
    bit_length = '0;
    for (int i = 0; i < CountWidth; i++) begin
      if (count_q[i]) bit_length = ShiftWidth'(i + 1);
    end
    normalized = count_q << (ShiftWidth'(CountWidth) - bit_length);
    divisor = '0;
    divisor[30:23] = ExpBias + 8'(bit_length) - 8'd1;
    divisor[22:0] = 23'({normalized, 23'h0} >> (CountWidth - 1));
    if (count_q == '0) divisor = Infinity;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[0], in_valid};
  end

  always_ff @(posedge clk) begin
    count_q   <= count;
    divisor_q <= divisor;
    tag_q[0]  <= in_tag;
    tag_q[1]  <= tag_q[0];
  end

  mrb_fp_div #(
      .TagWidth(TagWidth)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[1]),
      .a        (One),
      .b        (divisor_q),
      .in_tag   (tag_q[1]),
      .out_valid(out_valid),
      .result   (result),
      .out_tag  (out_tag)
  );

`ifndef SYNTHESIS
  mrb_fp_recip_latency :
  assert property (@(posedge clk) disable iff (!rst_n) Latency == DivLatency + 2);
  mrb_fp_recip_count_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown({count, in_tag}));
  mrb_fp_recip_result_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && result != '0 |-> result[31] == 1'b0 && result[30:23] != '0 &&
      result[30:23] <= ExpBias);
`endif

endmodule

module mrb_fp_recip
  import mrb_pkg::*;
#(
    parameter int unsigned CountWidth = SeqWidth + 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start_valid,
    input  logic  [CountWidth-1:0] count,
    output logic                   start_ready,
    output logic                   result_valid,
    output fp32_t                  result
);

  localparam int unsigned FracBits = 23;
  localparam int unsigned StepWidth = $clog2(FracBits + 1);
  localparam int unsigned ShiftWidth = $clog2(CountWidth + 1);
  localparam logic [7:0] ExpBias = 8'd127;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [CountWidth:0] remainder_t;

  logic                        busy_q;
  logic       [ StepWidth-1:0] step_q;
  count_t                      divisor_q;
  remainder_t                  remainder_q;
  logic       [  FracBits-1:0] quotient_q;
  logic       [           7:0] exponent_q;
  logic                        result_valid_q;
  fp32_t                       result_q;

  logic       [ShiftWidth-1:0] bit_length;
  count_t                      normalized;
  remainder_t                  shifted;
  logic                        quotient_bit;
  remainder_t                  remainder_next;
  logic                        round_up;
  logic       [          30:0] rounded;

  // bit length of the count
  always_comb begin
    bit_length = '0;
    for (int i = 0; i < CountWidth; i++) begin
      if (count[i]) bit_length = ShiftWidth'(i + 1);
    end
  end

  assign normalized = count << (ShiftWidth'(CountWidth) - bit_length);

  // one restoring step per cycle
  assign shifted = remainder_q << 1;
  assign quotient_bit = shifted >= {1'b0, divisor_q};
  assign remainder_next = quotient_bit ? shifted - {1'b0, divisor_q} : shifted;

  // round to nearest even on the last step
  assign round_up = quotient_bit && (remainder_next != '0 || quotient_q[0]);
  assign rounded = {exponent_q, quotient_q} + 31'(round_up);

  assign start_ready = !busy_q;
  assign result_valid = result_valid_q;
  assign result = result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q         <= 1'b0;
      step_q         <= '0;
      divisor_q      <= '0;
      remainder_q    <= '0;
      quotient_q     <= '0;
      exponent_q     <= '0;
      result_valid_q <= 1'b0;
      result_q       <= '0;
    end else begin
      result_valid_q <= 1'b0;
      if (start_valid && start_ready) begin
        if (count == '0) begin
          result_valid_q <= 1'b1;
          result_q       <= '0;
        end else begin
          // the quotient 2^CountWidth / normalized lies in (1, 2], so its integer bit is one
          busy_q      <= 1'b1;
          step_q      <= '0;
          divisor_q   <= normalized;
          remainder_q <= {1'b1, {CountWidth{1'b0}}} - {1'b0, normalized};
          quotient_q  <= '0;
          exponent_q  <= ExpBias - 8'(bit_length);
        end
      end else if (busy_q) begin
        remainder_q <= remainder_next;
        if (step_q == StepWidth'(FracBits)) begin
          busy_q         <= 1'b0;
          result_valid_q <= 1'b1;
          result_q       <= {1'b0, rounded};
        end else begin
          step_q     <= step_q + 1'b1;
          quotient_q <= {quotient_q[FracBits-2:0], quotient_bit};
        end
      end
    end
  end

`ifndef SYNTHESIS
  mrb_fp_recip_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && start_ready |-> !busy_q);
  mrb_fp_recip_count_known :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !$isunknown(count));
  mrb_fp_recip_result_normal :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result != '0 |-> result[30:23] != '0 && result[30:23] <= ExpBias);
`endif

endmodule

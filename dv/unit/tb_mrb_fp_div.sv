module tb_mrb_fp_div;

  import mrb_pkg::*;

  import "DPI-C" function int unsigned mrb_ref_div(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned mrb_ref_mul(
    input int unsigned a,
    input int unsigned b
  );

  localparam int unsigned TagWidth = 16;
  localparam int unsigned Latency = 19;
  localparam int unsigned DefaultOps = 400_000;

  typedef struct {
    fp32_t a;
    fp32_t b;
    fp32_t want;
    logic [TagWidth-1:0] tag;
    longint unsigned issued;
  } op_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  fp32_t a;
  fp32_t b;
  logic [TagWidth-1:0] in_tag;
  logic out_valid;
  fp32_t result;
  logic [TagWidth-1:0] out_tag;

  op_t pending[$];
  int unsigned seed;
  int unsigned ops;
  int unsigned issued;
  int unsigned checked;
  int unsigned subnormal_results;
  int unsigned special_results;
  longint unsigned cycle;
  logic [TagWidth-1:0] next_tag;
  int unsigned valid_percent;

  mrb_fp_div #(
      .TagWidth(TagWidth)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (a),
      .b        (b),
      .in_tag   (in_tag),
      .out_valid(out_valid),
      .result   (result),
      .out_tag  (out_tag)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void fail(input string reason);
    $display("FAIL tb_mrb_fp_div: %s", reason);
    $fatal(1);
  endfunction

  function automatic fp32_t special_operand();
    case ($urandom_range(11))
      0: return 32'h0000_0000;
      1: return 32'h8000_0000;
      2: return 32'h7f80_0000;
      3: return 32'hff80_0000;
      4: return 32'h7fc0_0000;
      5: return {1'($urandom), 8'hff, 23'($urandom) | 23'h1};
      6: return 32'h0000_0001;
      7: return 32'h007f_ffff;
      8: return 32'h0080_0000;
      9: return 32'h7f7f_ffff;
      10: return 32'h3f80_0000;
      default: return 32'hbf80_0000;
    endcase
  endfunction

  function automatic fp32_t subnormal_operand();
    fp32_t value;
    value = $urandom;
    value[30:23] = '0;
    if ($urandom_range(1) == 0) value[22:0] = 23'($urandom) >> $urandom_range(22);
    return value;
  endfunction

  function automatic fp32_t exponent_operand(input int low, input int high);
    fp32_t value;
    value = $urandom;
    value[30:23] = 8'($urandom_range(high, low));
    return value;
  endfunction

  // operand pairs that hit rounding ties, exact quotients and the range limits
  task automatic pick_operands(output fp32_t x, output fp32_t y);
    case ($urandom_range(11))
      0: begin
        x = special_operand();
        y = $urandom;
      end
      1: begin
        x = $urandom;
        y = special_operand();
      end
      2: begin
        x = special_operand();
        y = special_operand();
      end
      3: begin
        x = subnormal_operand();
        y = $urandom;
      end
      4: begin
        x = $urandom;
        y = subnormal_operand();
      end
      5: begin
        x = subnormal_operand();
        y = subnormal_operand();
      end
      6: begin
        // subnormal quotients around the smallest step, ties included
        x = exponent_operand(0, 30);
        y = {1'($urandom), 8'($urandom_range(160, 127)), $urandom_range(1) == 0 ? 23'h0 :
             23'($urandom)};
      end
      7: begin
        // overflow and the largest finite results
        x = exponent_operand(200, 254);
        y = exponent_operand(1, 60);
      end
      8: begin
        // exact quotients, the product of a short significand and the divisor
        fp32_t divisor;
        fp32_t factor;
        divisor = exponent_operand(100, 150);
        divisor[10:0] = '0;
        factor = exponent_operand(110, 140);
        factor[12:0] = '0;
        x = mrb_ref_mul(divisor, factor);
        y = divisor;
      end
      9: begin
        // equal and neighbouring significands
        x = $urandom;
        y = {1'($urandom), 8'($urandom_range(254, 1)), x[22:0] + 23'($urandom_range(2)) - 23'd1};
      end
      default: begin
        x = $urandom;
        y = $urandom;
      end
    endcase
  endtask

  // drive and check
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      a        <= '0;
      b        <= '0;
      in_tag   <= '0;
      pending.delete();
    end else begin
      cycle <= cycle + 1;

      if (out_valid) begin
        op_t want;
        if (pending.size() == 0) fail($sformatf("result %h with nothing in flight", result));
        want = pending.pop_front();
        if (out_tag !== want.tag) fail($sformatf("tag %h, want %h", out_tag, want.tag));
        if (cycle - want.issued != Latency)
          fail($sformatf("latency %0d, want %0d", cycle - want.issued, Latency));
        if (result !== want.want) begin
          fail($sformatf("%h / %h = %h, want %h", want.a, want.b, result, want.want));
        end
        if (result[30:23] == '0 && result[22:0] != '0) subnormal_results++;
        if (result[30:23] == 8'hff || result[30:0] == '0) special_results++;
        checked++;
      end

      in_valid <= 1'b0;
      if (issued < ops && $urandom_range(99) < valid_percent) begin
        op_t   op;
        fp32_t x;
        fp32_t y;
        pick_operands(x, y);
        op.a = x;
        op.b = y;
        op.want = mrb_ref_div(x, y);
        op.tag = next_tag;
        op.issued = cycle + 1;
        pending.push_back(op);
        in_valid <= 1'b1;
        a <= x;
        b <= y;
        in_tag <= next_tag;
        next_tag <= next_tag + 1'b1;
        issued++;
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops)) ops = DefaultOps;
    void'($urandom(seed));
    rst_n = 1'b0;
    cycle = 0;
    issued = 0;
    checked = 0;
    next_tag = '0;
    valid_percent = 100;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // back to back, then reset with operations in flight
    while (issued < ops / 4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // gaps in the operand stream
    valid_percent = 60;
    while (issued < ops / 2) @(posedge clk);
    valid_percent = 100;
    while (issued < ops) @(posedge clk);
    repeat (Latency + 4) @(posedge clk);
    if (pending.size() != 0) fail($sformatf("%0d results missing", pending.size()));
    if (subnormal_results < ops / 100) fail($sformatf("only %0d subnormal results", subnormal_results));
    $display("operations %0d checked, %0d subnormal and %0d special results", checked,
             subnormal_results, special_results);
    $display("PASS tb_mrb_fp_div");
    $finish;
  end

endmodule

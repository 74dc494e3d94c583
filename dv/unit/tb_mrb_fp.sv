module tb_mrb_fp;

  import mrb_pkg::*;
  import mrb_fp_pkg::*;

  import "DPI-C" function int unsigned mrb_ref_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned mrb_ref_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned mrb_ref_max(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned mrb_ref_fp16_to_fp32(input int unsigned h);
  import "DPI-C" function int unsigned mrb_ref_fp32_to_fp16(input int unsigned a);
  import "DPI-C" function int unsigned mrb_ref_fp32_to_bf16(input int unsigned a);

  localparam int unsigned AddDepth = FpAddStages;
  localparam int unsigned MulDepth = FpMulStages;
  localparam int unsigned DefaultCycles = 3_000_000;

  logic clk;
  logic enable;
  fp32_t add_a;
  fp32_t add_b;
  fp32_t add_sum;
  fp32_t mul_a;
  fp32_t mul_b;
  fp32_t mul_product;

  int unsigned seed;
  int unsigned cycles;
  int unsigned errors;
  int unsigned add_checked;
  int unsigned mul_checked;
  int unsigned func_checked;

  fp32_t add_expect[AddDepth];
  logic add_filled[AddDepth];
  fp32_t add_in_a[AddDepth];
  fp32_t add_in_b[AddDepth];
  fp32_t mul_expect[MulDepth];
  logic mul_filled[MulDepth];
  fp32_t mul_in_a[MulDepth];
  fp32_t mul_in_b[MulDepth];

  mrb_fp_add u_add (
      .clk   (clk),
      .enable(enable),
      .a     (add_a),
      .b     (add_b),
      .sum   (add_sum)
  );

  mrb_fp_mul u_mul (
      .clk    (clk),
      .enable (enable),
      .a      (mul_a),
      .b      (mul_b),
      .product(mul_product)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // operand classes
  function automatic fp32_t special_operand();
    fp32_t value;
    case ($urandom_range(
        13
    ))
      0: value = 32'h0000_0000;
      1: value = 32'h7f80_0000;
      2: value = 32'h7fc0_0000;
      3: value = {9'h0ff, 1'b0, 22'($urandom) | 22'h1};
      4: value = 32'h0000_0001;
      5: value = 32'h007f_ffff;
      6: value = 32'h0080_0000;
      7: value = 32'h7f7f_ffff;
      8: value = 32'h3f80_0000;
      9: value = {9'h0, 23'($urandom)};
      10: value = {1'b0, 8'($urandom_range(254, 250)), 23'($urandom)};
      11: value = {1'b0, 8'($urandom_range(3, 1)), 23'($urandom)};
      12: value = {1'b0, 8'($urandom_range(140, 115)), 23'($urandom) & 23'h7f_f000};
      default: value = {1'b0, 8'($urandom_range(130, 125)), 23'($urandom)};
    endcase
    value[31] = 1'($urandom);
    return value;
  endfunction

  // short significands make exact ties and carries common
  function automatic fp32_t random_operand();
    fp32_t value;
    value = $urandom_range(3) == 0 ? special_operand() : $urandom;
    if (!fp32_is_nan(value)) begin
      case ($urandom_range(
          5
      ))
        0: value[22:0] = value[22:0] & ~23'((1 << $urandom_range(22)) - 1);
        1: value[22:0] = 23'(1 << $urandom_range(2)) | 23'(1 << $urandom_range(22));
        default: ;
      endcase
    end
    return value;
  endfunction

  // b close to a, to exercise cancellation, carries and ties
  function automatic fp32_t partner_operand(input fp32_t a);
    fp32_t value;
    value = a;
    case ($urandom_range(
        5
    ))
      0: value[31] = ~a[31];
      1: value = {~a[31], a[30:0] ^ 31'($urandom_range(7))};
      2: value[30:23] = a[30:23] - 8'($urandom_range(26));
      3: value = {1'($urandom), a[30:23] - 8'($urandom_range(30, 22)), 23'($urandom)};
      4: value = {1'($urandom), a[30:23], 23'($urandom)};
      default: value = random_operand();
    endcase
    return value;
  endfunction

  // b chosen so that a * b lands near or below the smallest normal
  function automatic fp32_t tiny_partner(input logic [7:0] a_exp);
    fp32_t value;
    int    exponent;
    value = random_operand();
    exponent = 126 - int'(a_exp) - $urandom_range(26) + 2;
    if (exponent < 0) exponent = 0;
    if (exponent > 254) exponent = 254;
    value[30:23] = 8'(exponent);
    return value;
  endfunction

  task automatic check_functions(input fp32_t value, input fp32_t other);
    fp16_t half;
    fp32_t expect32;
    fp16_t expect16;
    half = value[15:0];

    expect32 = mrb_ref_fp16_to_fp32({16'h0, half});
    if (fp16_to_fp32(half) !== expect32) begin
      errors++;
      $display("fp16_to_fp32(%h) = %h, expected %h", half, fp16_to_fp32(half), expect32);
    end
    if (bf16_to_fp32(half) !== {half, 16'h0}) begin
      errors++;
      $display("bf16_to_fp32(%h) = %h", half, bf16_to_fp32(half));
    end
    expect16 = 16'(mrb_ref_fp32_to_fp16(value));
    if (fp32_to_fp16(value) !== expect16) begin
      errors++;
      $display("fp32_to_fp16(%h) = %h, expected %h", value, fp32_to_fp16(value), expect16);
    end
    expect16 = 16'(mrb_ref_fp32_to_bf16(value));
    if (fp32_to_bf16(value) !== expect16) begin
      errors++;
      $display("fp32_to_bf16(%h) = %h, expected %h", value, fp32_to_bf16(value), expect16);
    end
    expect32 = mrb_ref_max(value, other);
    if (fp32_max(value, other) !== expect32) begin
      errors++;
      $display("fp32_max(%h, %h) = %h, expected %h", value, other, fp32_max(value, other),
               expect32);
    end
    func_checked++;
  endtask

  // directed operand pairs, applied first
  fp32_t directed_a[$] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h8000_0000,
      32'h3f80_0000,
      32'h7f80_0000,
      32'h7f80_0000,
      32'h7f7f_ffff,
      32'h0000_0001,
      32'h0080_0000,
      32'h3f80_0001,
      32'h4b80_0000,
      32'h7fa0_0001,
      32'h0040_0000,
      32'h3f80_0000,
      32'h3400_0000,
      32'h0080_0001
  };
  fp32_t directed_b[$] = '{
      32'h8000_0000,
      32'h8000_0000,
      32'h0000_0000,
      32'hbf80_0000,
      32'hff80_0000,
      32'h0000_0000,
      32'h7f7f_ffff,
      32'h8000_0002,
      32'h8000_0001,
      32'h3380_0000,
      32'h3f80_0000,
      32'h3f80_0000,
      32'h0040_0000,
      32'h3380_0000,
      32'h3f80_0000,
      32'h3e80_0001
  };

  // reference pipelines, advanced after every enabled edge
  task automatic advance();
    for (int i = AddDepth - 1; i > 0; i--) begin
      add_expect[i] = add_expect[i-1];
      add_filled[i] = add_filled[i-1];
      add_in_a[i]   = add_in_a[i-1];
      add_in_b[i]   = add_in_b[i-1];
    end
    add_expect[0] = mrb_ref_add(add_a, add_b);
    add_filled[0] = 1'b1;
    add_in_a[0]   = add_a;
    add_in_b[0]   = add_b;
    for (int i = MulDepth - 1; i > 0; i--) begin
      mul_expect[i] = mul_expect[i-1];
      mul_filled[i] = mul_filled[i-1];
      mul_in_a[i]   = mul_in_a[i-1];
      mul_in_b[i]   = mul_in_b[i-1];
    end
    mul_expect[0] = mrb_ref_mul(mul_a, mul_b);
    mul_filled[0] = 1'b1;
    mul_in_a[0]   = mul_a;
    mul_in_b[0]   = mul_b;

    if (add_filled[AddDepth-1]) begin
      add_checked++;
      if (add_sum !== add_expect[AddDepth-1]) begin
        errors++;
        if (errors < 20)
          $display(
              "add %h + %h = %h, expected %h",
              add_in_a[AddDepth-1],
              add_in_b[AddDepth-1],
              add_sum,
              add_expect[AddDepth-1]
          );
      end
    end
    if (mul_filled[MulDepth-1]) begin
      mul_checked++;
      if (mul_product !== mul_expect[MulDepth-1]) begin
        errors++;
        if (errors < 20)
          $display(
              "mul %h * %h = %h, expected %h",
              mul_in_a[MulDepth-1],
              mul_in_b[MulDepth-1],
              mul_product,
              mul_expect[MulDepth-1]
          );
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = DefaultCycles;
    void'($urandom(seed));
    errors = 0;
    add_checked = 0;
    mul_checked = 0;
    func_checked = 0;
    for (int i = 0; i < AddDepth; i++) add_filled[i] = 1'b0;
    for (int i = 0; i < MulDepth; i++) mul_filled[i] = 1'b0;
    enable = 1'b0;
    add_a  = '0;
    add_b  = '0;
    mul_a  = '0;
    mul_b  = '0;

    // every binary16 pattern through the conversion helpers
    for (int h = 0; h < 65536; h++) begin
      check_functions({16'h0, 16'(h)}, fp32_t'($urandom));
    end

    for (int i = 0; i < directed_a.size(); i++) begin
      @(negedge clk);
      if (enable) advance();
      enable = 1'b1;
      add_a  = directed_a[i];
      add_b  = directed_b[i];
      mul_a  = directed_a[i];
      mul_b  = directed_b[i];
    end

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (enable) advance();
      enable = $urandom_range(7) != 0;
      add_a  = random_operand();
      add_b  = partner_operand(add_a);
      mul_a  = random_operand();
      mul_b  = $urandom_range(1) == 0 ? random_operand() : partner_operand(mul_a);
      if (cycle % 4 == 0) check_functions(add_a, add_b);
      if (cycle > 64 && add_checked == 0) $fatal(1, "FAIL tb_mrb_fp: adder output never checked");
    end

    @(negedge clk);
    if (enable) advance();
    if (errors != 0) $fatal(1, "FAIL tb_mrb_fp: %0d mismatches", errors);
    if (add_checked < cycles / 2 || mul_checked < cycles / 2)
      $fatal(1, "FAIL tb_mrb_fp: too few results checked");
    $display("checked %0d sums, %0d products, %0d conversion sets", add_checked, mul_checked,
             func_checked);
    $display("PASS tb_mrb_fp");
    $finish;
  end

endmodule

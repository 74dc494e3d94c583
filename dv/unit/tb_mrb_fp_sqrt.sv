module tb_mrb_fp_sqrt;

  import mrb_pkg::*;
  import mrb_fp_pkg::*;

  import "DPI-C" function int unsigned mrb_ref_sqrt(input int unsigned a);

  localparam int unsigned DefaultCycles = 2_000_000;
  localparam int unsigned TagWidth = 24;
  localparam int unsigned MaxLatency = 64;

  typedef logic [TagWidth-1:0] tag_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  fp32_t radicand;
  tag_t in_tag;
  logic out_valid;
  fp32_t root;
  tag_t out_tag;

  int unsigned seed;
  int unsigned cycles;
  int unsigned errors;
  int unsigned checked;
  int unsigned latency;
  tag_t next_tag;
  fp32_t sent_value[$];
  tag_t sent_tag[$];
  int unsigned sent_cycle[$];
  int unsigned cycle_count;

  mrb_fp_sqrt #(
      .tag_t(tag_t)
  ) u_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .radicand (radicand),
      .in_tag   (in_tag),
      .out_valid(out_valid),
      .root     (root),
      .out_tag  (out_tag)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // operand classes: specials, subnormals, both exponent parities, perfect squares
  function automatic fp32_t random_radicand();
    fp32_t value;
    logic [11:0] base;
    case ($urandom_range(
        11
    ))
      0: value = 32'h0000_0000;
      1: value = 32'h7f80_0000;
      2: value = {9'h0ff, 1'($urandom), 22'($urandom) | 22'h1};
      3: value = {9'h0, 23'($urandom)};
      4: value = {9'h0, 23'(1 << $urandom_range(22))};
      5: value = {1'b0, 8'($urandom_range(254, 240)), 23'($urandom)};
      6: value = {1'b0, 8'($urandom_range(3, 1)), 23'($urandom)};
      7: begin
        base  = 12'($urandom);
        value = $shortrealtobits(shortreal'(int'(base) * int'(base)));
      end
      8: value = {1'b0, 8'($urandom), 23'h7f_ffff};
      9: value = {1'b0, 8'($urandom), 23'h0};
      default: value = {1'b0, 31'($urandom)};
    endcase
    if ($urandom_range(9) == 0) value[31] = 1'b1;
    return value;
  endfunction

  fp32_t directed[$] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h3f80_0000,
      32'h4080_0000,
      32'h4000_0000,
      32'h7f80_0000,
      32'hff80_0000,
      32'hbf80_0000,
      32'h7fc0_0000,
      32'h7f80_0001,
      32'h0000_0001,
      32'h0000_0002,
      32'h007f_ffff,
      32'h0080_0000,
      32'h7f7f_ffff,
      32'h407f_ffff,
      32'h3f7f_ffff,
      32'h3f80_0001
  };

  task automatic drive(input logic valid, input fp32_t value);
    in_valid = valid;
    radicand = value;
    in_tag   = next_tag;
    if (valid) begin
      sent_value.push_back(value);
      sent_tag.push_back(next_tag);
      sent_cycle.push_back(cycle_count);
      next_tag++;
    end
  endtask

  // results come back in order, one per accepted radicand
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (rst_n && out_valid) begin
      fp32_t value;
      fp32_t expect_root;
      if (sent_value.size() == 0) begin
        errors++;
        $display("result %h with nothing outstanding", root);
      end else begin
        value = sent_value.pop_front();
        expect_root = mrb_ref_sqrt(value);
        latency = cycle_count - sent_cycle.pop_front();
        if (out_tag !== sent_tag.pop_front()) begin
          errors++;
          $display("tag %h out of order", out_tag);
        end
        if (root !== expect_root) begin
          errors++;
          if (errors < 20) $display("sqrt(%h) = %h, expected %h", value, root, expect_root);
        end
        checked++;
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = DefaultCycles;
    void'($urandom(seed));
    errors = 0;
    checked = 0;
    next_tag = '0;
    cycle_count = 0;
    latency = 0;
    rst_n = 1'b0;
    drive(1'b0, '0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    foreach (directed[i]) begin
      @(negedge clk);
      drive(1'b1, directed[i]);
    end

    // every significand of one even and one odd exponent
    for (int unsigned f = 0; f < (1 << 23); f += 1 + $urandom_range(63)) begin
      @(negedge clk);
      drive(1'b1, {1'b0, 8'd126 + 8'(f[0]), 23'(f)});
    end

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      drive($urandom_range(7) != 0, random_radicand());
    end

    @(negedge clk);
    drive(1'b0, '0);
    repeat (MaxLatency) @(negedge clk);
    if (sent_value.size() != 0) $fatal(1, "FAIL tb_mrb_fp_sqrt: %0d results lost", sent_value.size());
    if (errors != 0) $fatal(1, "FAIL tb_mrb_fp_sqrt: %0d mismatches", errors);
    if (checked < cycles / 2) $fatal(1, "FAIL tb_mrb_fp_sqrt: too few results checked");
    $display("checked %0d roots, latency %0d cycles", checked, latency);
    $display("PASS tb_mrb_fp_sqrt");
    $finish;
  end

endmodule

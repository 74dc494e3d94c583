module tb_mrb_dequant;

  import mrb_pkg::*;

  import "DPI-C" function int unsigned mrb_ref_fp16_to_fp32(input int unsigned h);
  import "DPI-C" function int unsigned mrb_ref_dequant(
    input int q,
    input int unsigned scale,
    input int unsigned bias
  );

  localparam int unsigned DefaultBeats = 40_000;
  localparam int unsigned WatchdogCycles = 2000;
  localparam int unsigned StreamBeats = 2000;
  localparam int unsigned StreamSlack = 32;

  typedef struct {
    deq_out_t beat;
    int unsigned lanes;
  } expect_t;

  logic        clk;
  logic        rst_n;
  logic        in_valid;
  deq_in_t     in;
  logic        in_ready;
  logic        out_valid;
  deq_out_t    out;
  logic        out_ready;

  expect_t     expected      [$];
  int unsigned seed;
  int unsigned beats;
  int unsigned errors;
  int unsigned sent;
  int unsigned received;
  int unsigned idle_cycles;
  int unsigned ready_percent;
  int unsigned format_count  [5];

  mrb_dequant #(
      .Cfg(MrbDefaultCfg)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in       (in),
      .in_ready (in_ready),
      .out_valid(out_valid),
      .out      (out),
      .out_ready(out_ready)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // binary16 operands with the edge cases weighted up
  function automatic fp16_t random_half();
    fp16_t value;
    case ($urandom_range(
        11
    ))
      0: value = 16'h0000;
      1: value = 16'h7c00;
      2: value = 16'h7e00 | 16'($urandom_range(255));
      3: value = 16'h0001;
      4: value = 16'(10'($urandom));
      5: value = 16'h7bff;
      6: value = 16'h0400;
      7: value = {1'b0, 5'($urandom_range(18, 12)), 10'($urandom)};
      default: value = 16'($urandom);
    endcase
    value[15] = value[15] ^ 1'($urandom);
    return value;
  endfunction

  function automatic data_t random_data(input row_fmt_e fmt);
    data_t data;
    for (int i = 0; i < DataBytes / 4; i++) data[32*i+:32] = $urandom;
    for (int i = 0; i < DataBytes / 2; i++) begin
      if ((fmt == FmtFp16 || fmt == FmtBf16) && $urandom_range(3) == 0)
        data[16*i+:16] = random_half();
    end
    if (fmt == FmtFp32) begin
      for (int i = 0; i < Fp32PerBeat; i++) begin
        case ($urandom_range(
            9
        ))
          0: data[32*i+:32] = 32'h7f80_0000 | 32'($urandom_range(1)) << 31;
          1: data[32*i+:32] = 32'h7f80_0001 + 32'($urandom_range(1000));
          2: data[32*i+:32] = 32'(23'($urandom));
          3: data[32*i+:32] = 32'h8000_0000;
          default: ;
        endcase
      end
    end
    return data;
  endfunction

  function automatic fp32_t half_to_single(input fp16_t value);
    return fp32_t'(mrb_ref_fp16_to_fp32({16'h0, value}));
  endfunction

  // model: lane values of one output beat
  task automatic model_beat(input deq_in_t beat, input int half, input logic last);
    expect_t item;
    int      element;
    int      quant;
    fp32_t   value;
    item.beat = '0;
    item.beat.slot = beat.slot;
    item.beat.seq = beat.seq;
    item.beat.last = last;
    item.beat.error = beat.error;
    item.beat.weight = beat.weight;
    item.beat.first_elem = beat.first_elem + elem_idx_t'(64 * half);
    case (beat.fmt)
      FmtFp32: item.lanes = 16;
      FmtBf16, FmtFp16: item.lanes = 32;
      default: item.lanes = 64;
    endcase
    item.beat.lanes = 7'(item.lanes);
    for (int lane = 0; lane < item.lanes; lane++) begin
      case (beat.fmt)
        FmtFp32: value = beat.data[32*lane+:32];
        FmtBf16: value = {beat.data[16*lane+:16], 16'h0};
        FmtFp16: value = half_to_single(beat.data[16*lane+:16]);
        FmtInt8: begin
          quant = int'($signed(beat.data[8*lane+:8]));
          value = mrb_ref_dequant(quant, {16'h0, beat.scale}, {16'h0, beat.bias});
        end
        default: begin
          element = 64 * half + lane;
          quant   = int'($signed(beat.data[4*element+:4]));
          value   = mrb_ref_dequant(quant, {16'h0, beat.scale}, {16'h0, beat.bias});
        end
      endcase
      // every NaN leaves the converter in canonical form
      if (value[30:23] == 8'hff && value[22:0] != '0) value = 32'h7fc0_0000;
      item.beat.value[lane] = value;
    end
    expected.push_back(item);
  endtask

  task automatic model_accept(input deq_in_t beat);
    if (beat.fmt == FmtInt4) begin
      model_beat(beat, 0, 1'b0);
      model_beat(beat, 1, beat.last);
    end else begin
      model_beat(beat, 0, beat.last);
    end
    format_count[beat.fmt]++;
  endtask

  function automatic deq_in_t random_beat();
    deq_in_t  beat;
    row_fmt_e fmt;
    fmt = row_fmt_e'($urandom_range(4));
    beat.fmt = fmt;
    beat.slot = slot_t'($urandom);
    beat.seq = seq_t'($urandom);
    beat.last = 1'($urandom);
    beat.error = $urandom_range(15) == 0;
    beat.first_elem = elem_idx_t'(64 * $urandom_range(6));
    beat.weight = $urandom;
    beat.scale = random_half();
    beat.bias = random_half();
    beat.data = random_data(fmt);
    return beat;
  endfunction

  task automatic check_output();
    expect_t item;
    if (expected.size() == 0) begin
      errors++;
      $display("unexpected output beat seq %h", out.seq);
      return;
    end
    item = expected.pop_front();
    if (out.slot !== item.beat.slot || out.seq !== item.beat.seq ||
        out.last !== item.beat.last || out.error !== item.beat.error ||
        out.weight !== item.beat.weight || out.first_elem !== item.beat.first_elem ||
        out.lanes !== item.beat.lanes) begin
      errors++;
      if (errors < 20)
        $display(
            "sideband mismatch: got seq %h last %b first %0d lanes %0d, expected seq %h last %b first %0d lanes %0d",
            out.seq,
            out.last,
            out.first_elem,
            out.lanes,
            item.beat.seq,
            item.beat.last,
            item.beat.first_elem,
            item.beat.lanes
        );
    end
    for (int lane = 0; lane < item.lanes; lane++) begin
      if (out.value[lane] !== item.beat.value[lane]) begin
        errors++;
        if (errors < 20)
          $display(
              "lane %0d seq %h: got %h, expected %h",
              lane,
              out.seq,
              out.value[lane],
              item.beat.value[lane]
          );
      end
    end
    received++;
  endtask

  // sample both channels on the clock, drive between edges
  always @(posedge clk) begin
    if (rst_n) begin
      if (in_valid && in_ready) begin
        model_accept(in);
        sent++;
      end
      if (out_valid && out_ready) check_output();
    end
  end

  task automatic drive(input int unsigned count, input bit first_cycle_access);
    int unsigned issued;
    int unsigned seen;
    deq_in_t next;
    issued = 0;
    seen = sent;
    idle_cycles = 0;
    next = random_beat();
    if (first_cycle_access) begin
      in_valid = 1'b1;
      in = next;
    end
    while (issued < count) begin
      @(negedge clk);
      if (sent != seen) begin
        seen = sent;
        issued++;
        in_valid = 1'b0;
        next = random_beat();
      end
      if (!in_valid && $urandom_range(99) < 80) begin
        in_valid = 1'b1;
        in = next;
      end
      if ($urandom_range(999) == 0) ready_percent = $urandom_range(100, 10);
      out_ready = $urandom_range(99) < ready_percent;
      if (out_valid && out_ready || sent != seen) idle_cycles = 0;
      else idle_cycles++;
      if (idle_cycles > WatchdogCycles) $fatal(1, "FAIL tb_mrb_dequant: no progress");
    end
    in_valid = 1'b0;
  endtask

  task automatic drain();
    idle_cycles = 0;
    while (expected.size() != 0) begin
      @(negedge clk);
      out_ready = $urandom_range(3) != 0;
      idle_cycles++;
      if (idle_cycles > WatchdogCycles) $fatal(1, "FAIL tb_mrb_dequant: output never drained");
    end
  endtask

  // a steady stream with the output always ready must move one beat per cycle
  task automatic stream();
    int unsigned start_received;
    int unsigned start_sent;
    int unsigned seen;
    int unsigned cycles;
    start_received = received;
    cycles = 0;
    out_ready = 1'b1;
    in_valid = 1'b1;
    in = random_beat();
    if (in.fmt == FmtInt4) in.fmt = FmtInt8;
    start_sent = sent;
    seen = sent;
    while (received - start_received < StreamBeats) begin
      @(negedge clk);
      cycles++;
      if (sent - start_sent >= StreamBeats) begin
        in_valid = 1'b0;
      end else if (sent != seen) begin
        seen = sent;
        in   = random_beat();
        if (in.fmt == FmtInt4) in.fmt = FmtInt8;
      end
      if (cycles > StreamBeats + StreamSlack) begin
        $fatal(1, "FAIL tb_mrb_dequant: %0d of %0d beats in %0d cycles", received - start_received,
               StreamBeats, cycles);
      end
    end
    in_valid = 1'b0;
    $display("stream: %0d beats in %0d cycles", StreamBeats, cycles);
  endtask

  // directed: scale and bias edge cases on fixed data
  task automatic send_one(input deq_in_t beat);
    int unsigned target;
    target = sent + 1;
    @(negedge clk);
    in_valid = 1'b1;
    in = beat;
    while (sent != target) begin
      @(negedge clk);
      out_ready = 1'($urandom_range(1));
    end
    in_valid = 1'b0;
  endtask

  task automatic directed();
    fp16_t scales[$] = '{
        16'h0000,
        16'h8000,
        16'h0001,
        16'h83ff,
        16'h7bff,
        16'h7c00,
        16'hfc00,
        16'h7e00,
        16'h3c00,
        16'h0400
    };
    fp16_t biases[$] = '{16'h8000, 16'h0000, 16'h7c00, 16'hfc00, 16'h7bff, 16'h0001, 16'h3c00};
    deq_in_t beat;
    for (int s = 0; s < scales.size(); s++) begin
      for (int b = 0; b < biases.size(); b++) begin
        beat = random_beat();
        beat.fmt = b % 2 == 0 ? FmtInt8 : FmtInt4;
        beat.scale = scales[s];
        beat.bias = biases[b];
        for (int i = 0; i < DataBytes; i++) beat.data[8*i+:8] = 8'(i * 37 + s);
        beat.data[7:0]   = 8'h80;
        beat.data[15:8]  = 8'h00;
        beat.data[23:16] = 8'h7f;
        beat.data[31:24] = 8'h87;
        send_one(beat);
      end
    end
    // every subnormal and special binary16 lane pattern
    for (int h = 0; h < 65536; h += 32) begin
      beat = random_beat();
      beat.fmt = FmtFp16;
      for (int i = 0; i < 32; i++) beat.data[16*i+:16] = 16'(h + i);
      send_one(beat);
    end
    drain();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("beats=%d", beats)) beats = DefaultBeats;
    void'($urandom(seed));
    errors = 0;
    sent = 0;
    received = 0;
    ready_percent = 70;
    foreach (format_count[i]) format_count[i] = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in = '0;
    out_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    directed();
    drain();
    stream();

    drive(beats / 2, 1'b0);

    // reset in mid-traffic, then an access in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    expected.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    drive(beats / 2, 1'b1);
    drain();

    repeat (10) @(negedge clk);
    if (out_valid) $fatal(1, "FAIL tb_mrb_dequant: output after drain");
    if (errors != 0) $fatal(1, "FAIL tb_mrb_dequant: %0d mismatches", errors);
    foreach (format_count[i])
    if (format_count[i] < beats / 10) $fatal(1, "FAIL tb_mrb_dequant: format %0d not covered", i);
    $display("sent %0d beats, checked %0d output beats", sent, received);
    $display("PASS tb_mrb_dequant");
    $finish;
  end

endmodule

package mrb_tb_pkg;

  typedef enum int {
    TbFmtFp32 = 0,
    TbFmtBf16 = 1,
    TbFmtFp16 = 2,
    TbFmtInt8 = 3,
    TbFmtInt4 = 4
  } tb_fmt_e;

  typedef enum int {
    TbPoolSum  = 0,
    TbPoolMean = 1,
    TbPoolMax  = 2,
    TbPoolWsum = 3
  } tb_pool_e;

  typedef enum int {
    TbOrderArrival       = 0,
    TbOrderDeterministic = 1
  } tb_order_e;

  typedef enum int {
    TbOorZero  = 0,
    TbOorSkip  = 1,
    TbOorAbort = 2
  } tb_oor_e;

  typedef enum int {
    TbOutFp32 = 0,
    TbOutBf16 = 1,
    TbOutFp16 = 2
  } tb_out_e;

  localparam int CodeNone = 8'h00;
  localparam int CodeDescRead = 8'h01;
  localparam int CodeOffsetRead = 8'h02;
  localparam int CodeIndexRead = 8'h03;
  localparam int CodeWeightRead = 8'h04;
  localparam int CodeRowRead = 8'h05;
  localparam int CodeIndexRange = 8'h06;
  localparam int CodeBadDesc = 8'h07;
  localparam int CodeShapeChange = 8'h08;
  localparam int CodeBadOffsets = 8'h09;
  localparam int CodeOptimMem = 8'h0a;
  localparam int CodeOutWrite = 8'h0b;

  // run state
  int unsigned error_count;
  string first_error = "";
  longint unsigned cycle;
  bit verbose;
  bit abort_run;
  bit muted;

  // Verilog flops with asynchronous reset see no edge when reset is already low at power-up, so port checks in
  // reset start after the first clock edges of the first reset
  bit power_up = 1;

  function automatic void tb_error(string msg);
    if (error_count == 0) first_error = msg;
    error_count++;
    if (error_count <= 40 && !muted) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  // a failure after which the run cannot go on usefully
  function automatic void tb_fatal(string msg);
    tb_error(msg);
    abort_run = 1;
  endfunction

  function automatic void tb_note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  function automatic bit [63:0] mix64(bit [63:0] x);
    x = x ^ (x >> 30);
    x = x * 64'hbf58_476d_1ce4_e5b9;
    x = x ^ (x >> 27);
    x = x * 64'h94d0_49bb_1331_11eb;
    x = x ^ (x >> 31);
    return x;
  endfunction

  function automatic bit [63:0] hash3(bit [63:0] a, bit [63:0] b, bit [63:0] c);
    return mix64(mix64(mix64(a) ^ b) + c);
  endfunction

  function automatic int urand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic int fmt_elem_bits(int fmt);
    case (fmt)
      TbFmtFp32: return 32;
      TbFmtBf16, TbFmtFp16: return 16;
      TbFmtInt8: return 8;
      default: return 4;
    endcase
  endfunction

  function automatic int row_size(int fmt, int dim);
    case (fmt)
      TbFmtFp32: return 4 * dim;
      TbFmtBf16, TbFmtFp16: return 2 * dim;
      TbFmtInt8: return dim + 4;
      default: return dim / 2 + 4;
    endcase
  endfunction

  function automatic int row_beat_count(int fmt, int dim);
    return (row_size(fmt, dim) + 63) / 64;
  endfunction

  function automatic int min_stride(int fmt, int dim);
    return row_beat_count(fmt, dim) * 64;
  endfunction

endpackage

package mrb_ref_pkg;
  import mrb_tb_pkg::*;
  import mrb_mem_pkg::*;
  import mrb_sink_pkg::*;

  localparam bit [31:0] TbFp32QNaN = 32'h7fc0_0000;
  localparam bit [15:0] TbBf16QNaN = 16'h7fc0;
  localparam bit [15:0] TbFp16QNaN = 16'h7e00;
  localparam int unsigned NoBag = 32'hffff_ffff;

  typedef enum int {
    ClsZero,
    ClsFinite,
    ClsInf,
    ClsNaN
  } fp_class_e;

  typedef struct {
    bit sign;
    fp_class_e cls;
    bit [127:0] mag;
    int exp2;
  } fp_parts_t;

  // value = mag * 2^exp2
  function automatic fp_parts_t fp_unpack(bit [63:0] x, int ebits, int mbits);
    fp_parts_t p;
    longint unsigned emask = (64'd1 << ebits) - 1;
    longint unsigned ef = (x >> mbits) & emask;
    longint unsigned f = x & ((64'd1 << mbits) - 1);
    int bias = (1 << (ebits - 1)) - 1;
    p.sign = x[ebits+mbits];
    p.mag = 0;
    p.exp2 = 0;
    if (ef == emask) p.cls = (f != 0) ? ClsNaN : ClsInf;
    else if (ef == 0) begin
      p.cls = (f != 0) ? ClsFinite : ClsZero;
      p.mag = 128'(f);
      p.exp2 = 1 - bias - mbits;
    end else begin
      p.cls = ClsFinite;
      p.mag = 128'(f | (64'd1 << mbits));
      p.exp2 = int'(ef) - bias - mbits;
    end
    return p;
  endfunction

  // round to nearest even into a format of ebits and mbits, with gradual underflow
  function automatic bit [63:0] fp_pack(bit sign, bit [127:0] mag, int exp2, int ebits, int mbits);
    int bias = (1 << (ebits - 1)) - 1;
    int emin = 1 - bias - mbits;
    int top;
    int shift;
    int e;
    bit [127:0] mant;
    bit [127:0] rem;
    bit [127:0] half;
    longint unsigned field;
    bit [63:0] sbit = sign ? (64'd1 << (ebits + mbits)) : 64'd0;
    if (mag == 0) return sbit;
    top = 127;
    while (!mag[top]) top--;
    shift = top - mbits;
    if (exp2 + shift < emin) shift = emin - exp2;
    if (shift <= 0) mant = mag << (-shift);
    else if (shift >= 128) mant = 0;
    else begin
      mant = mag >> shift;
      rem = mag & ((128'd1 << shift) - 1);
      half = 128'd1 << (shift - 1);
      if (rem > half || (rem == half && mant[0])) mant = mant + 1;
    end
    e = exp2 + shift;
    if (mant[mbits+1]) begin
      mant = mant >> 1;
      e++;
    end
    field = mant[mbits] ? longint'(e + mbits + bias) : 0;
    if (field >= (64'd1 << ebits) - 1) return sbit | (((64'd1 << ebits) - 1) << mbits);
    return sbit | (field << mbits) | (mant[63:0] & ((64'd1 << mbits) - 1));
  endfunction

  function automatic bit [31:0] f32_add(bit [31:0] a, bit [31:0] b);
    fp_parts_t x = fp_unpack(64'(a), 8, 23);
    fp_parts_t y = fp_unpack(64'(b), 8, 23);
    fp_parts_t t;
    bit [127:0] mx;
    bit [127:0] my;
    int e;
    int d;
    if (x.cls == ClsNaN || y.cls == ClsNaN) return TbFp32QNaN;
    if (x.cls == ClsInf && y.cls == ClsInf) return (x.sign == y.sign) ? a : TbFp32QNaN;
    if (x.cls == ClsInf) return a;
    if (y.cls == ClsInf) return b;
    if (x.cls == ClsZero && y.cls == ClsZero) return {x.sign & y.sign, 31'h0};
    if (x.cls == ClsZero) return b;
    if (y.cls == ClsZero) return a;
    if (y.exp2 > x.exp2) begin
      t = x;
      x = y;
      y = t;
    end
    d = x.exp2 - y.exp2;
    // past 100 bits the smaller operand only matters as a sticky bit
    if (d <= 100) begin
      mx = x.mag << d;
      my = y.mag;
      e = y.exp2;
    end else begin
      mx = x.mag << 3;
      my = 1;
      e = x.exp2 - 3;
    end
    if (x.sign == y.sign) return 32'(fp_pack(x.sign, mx + my, e, 8, 23));
    if (mx > my) return 32'(fp_pack(x.sign, mx - my, e, 8, 23));
    if (my > mx) return 32'(fp_pack(y.sign, my - mx, e, 8, 23));
    return 32'h0;
  endfunction

  function automatic bit [31:0] f32_mul(bit [31:0] a, bit [31:0] b);
    fp_parts_t x = fp_unpack(64'(a), 8, 23);
    fp_parts_t y = fp_unpack(64'(b), 8, 23);
    bit s = x.sign ^ y.sign;
    if (x.cls == ClsNaN || y.cls == ClsNaN) return TbFp32QNaN;
    if ((x.cls == ClsInf && y.cls == ClsZero) || (x.cls == ClsZero && y.cls == ClsInf)) return TbFp32QNaN;
    if (x.cls == ClsInf || y.cls == ClsInf) return {s, 8'hff, 23'h0};
    if (x.cls == ClsZero || y.cls == ClsZero) return {s, 31'h0};
    return 32'(fp_pack(s, x.mag * y.mag, x.exp2 + y.exp2, 8, 23));
  endfunction

  function automatic real f2r(bit [31:0] a);
    fp_parts_t x = fp_unpack(64'(a), 8, 23);
    case (x.cls)
      ClsZero: return $bitstoreal({x.sign, 63'h0});
      ClsInf: return $bitstoreal({x.sign, 11'h7ff, 52'h0});
      ClsNaN: return $bitstoreal({1'b0, 11'h7ff, 52'h8_0000_0000_0000});
      default: return $bitstoreal(fp_pack(x.sign, x.mag, x.exp2, 11, 52));
    endcase
  endfunction

  function automatic bit [31:0] r2f(real r);
    fp_parts_t x = fp_unpack($realtobits(r), 11, 52);
    case (x.cls)
      ClsZero: return {x.sign, 31'h0};
      ClsInf: return {x.sign, 8'hff, 23'h0};
      ClsNaN: return TbFp32QNaN;
      default: return 32'(fp_pack(x.sign, x.mag, x.exp2, 8, 23));
    endcase
  endfunction

  function automatic bit [31:0] f32_next_up(bit [31:0] a);
    if (a[30:0] == 0) return 32'h0000_0001;
    return a[31] ? a - 1 : a + 1;
  endfunction

  function automatic bit [31:0] f32_next_down(bit [31:0] a);
    if (a[30:0] == 0) return 32'h8000_0001;
    return a[31] ? a + 1 : a - 1;
  endfunction

  function automatic bit [31:0] r2f_up(real r);
    bit [31:0] f = r2f(r);
    if (f2r(f) < r) f = f32_next_up(f);
    return f;
  endfunction

  function automatic bit [31:0] r2f_down(real r);
    bit [31:0] f = r2f(r);
    if (f2r(f) > r) f = f32_next_down(f);
    return f;
  endfunction

  function automatic bit [31:0] f32_max(bit [31:0] a, bit [31:0] b);
    fp_parts_t x = fp_unpack(64'(a), 8, 23);
    fp_parts_t y = fp_unpack(64'(b), 8, 23);
    if (x.cls == ClsNaN || y.cls == ClsNaN) return TbFp32QNaN;
    if (x.cls == ClsZero && y.cls == ClsZero) return {x.sign & y.sign, 31'h0};
    return (f2r(a) >= f2r(b)) ? a : b;
  endfunction

  function automatic bit [31:0] h2f(bit [15:0] h);
    fp_parts_t x = fp_unpack(64'(h), 5, 10);
    case (x.cls)
      ClsZero: return {x.sign, 31'h0};
      ClsInf: return {x.sign, 8'hff, 23'h0};
      ClsNaN: return {x.sign, 8'hff, h[9:0], 13'h0};
      default: return 32'(fp_pack(x.sign, x.mag, x.exp2, 8, 23));
    endcase
  endfunction

  function automatic bit [31:0] b2f(bit [15:0] h);
    return {h, 16'h0};
  endfunction

  function automatic bit [15:0] f2b(bit [31:0] a);
    fp_parts_t x = fp_unpack(64'(a), 8, 23);
    case (x.cls)
      ClsZero: return {x.sign, 15'h0};
      ClsInf: return {x.sign, 8'hff, 7'h0};
      ClsNaN: return TbBf16QNaN;
      default: return 16'(fp_pack(x.sign, x.mag, x.exp2, 8, 7));
    endcase
  endfunction

  function automatic bit [15:0] f2h(bit [31:0] a);
    fp_parts_t x = fp_unpack(64'(a), 8, 23);
    case (x.cls)
      ClsZero: return {x.sign, 15'h0};
      ClsInf: return {x.sign, 5'h1f, 10'h0};
      ClsNaN: return TbFp16QNaN;
      default: return 16'(fp_pack(x.sign, x.mag, x.exp2, 5, 10));
    endcase
  endfunction

  function automatic bit [31:0] i2f(int q);
    if (q == 0) return 32'h0;
    return 32'(fp_pack(q < 0, 128'(q < 0 ? -q : q), 0, 8, 23));
  endfunction

  function automatic bit [31:0] f32_recip(int n);
    bit [127:0] num = 128'd1 << 100;
    bit [127:0] quo = num / 128'(n);
    bit [127:0] rem = num % 128'(n);
    return 32'(fp_pack(0, (quo << 1) | 128'(rem != 0), -101, 8, 23));
  endfunction

  function automatic bit [31:0] f32_sub(bit [31:0] a, bit [31:0] b);
    return f32_add(a, {~b[31], b[30:0]});
  endfunction

  function automatic bit [31:0] f32_div(bit [31:0] a, bit [31:0] b);
    fp_parts_t x = fp_unpack(64'(a), 8, 23);
    fp_parts_t y = fp_unpack(64'(b), 8, 23);
    bit s = x.sign ^ y.sign;
    bit [127:0] num;
    bit [127:0] quo;
    bit [127:0] rem;
    if (x.cls == ClsNaN || y.cls == ClsNaN) return TbFp32QNaN;
    if ((x.cls == ClsInf && y.cls == ClsInf) || (x.cls == ClsZero && y.cls == ClsZero)) return TbFp32QNaN;
    if (x.cls == ClsInf || y.cls == ClsZero) return {s, 8'hff, 23'h0};
    if (x.cls == ClsZero || y.cls == ClsInf) return {s, 31'h0};
    // 64 extra quotient bits leave a sticky bit well below the rounding point
    num = x.mag << 64;
    quo = num / y.mag;
    rem = num % y.mag;
    return 32'(fp_pack(s, (quo << 1) | 128'(rem != 0), x.exp2 - y.exp2 - 65, 8, 23));
  endfunction

  function automatic bit [127:0] isqrt128(bit [127:0] n);
    bit [127:0] root = 0;
    bit [127:0] bit_val = 128'd1 << 126;
    while (bit_val > n) bit_val = bit_val >> 2;
    while (bit_val != 0) begin
      if (n >= root + bit_val) begin
        n = n - (root + bit_val);
        root = (root >> 1) + bit_val;
      end else root = root >> 1;
      bit_val = bit_val >> 2;
    end
    return root;
  endfunction

  function automatic bit [31:0] f32_sqrt(bit [31:0] a);
    fp_parts_t x = fp_unpack(64'(a), 8, 23);
    bit [127:0] m;
    bit [127:0] root;
    int e;
    if (x.cls == ClsNaN) return TbFp32QNaN;
    if (x.cls == ClsZero) return a;
    if (x.sign) return TbFp32QNaN;
    if (x.cls == ClsInf) return a;
    m = x.mag;
    e = x.exp2;
    if (e % 2 != 0) begin
      m = m << 1;
      e = e - 1;
    end
    m = m << 100;
    e = e - 100;
    root = isqrt128(m);
    return 32'(fp_pack(0, (root << 1) | 128'(root * root != m), e / 2 - 1, 8, 23));
  endfunction

  // random number of element i of a row for stochastic rounding
  function automatic bit [15:0] sr_random(bit [31:0] seed, longint unsigned row, int i);
    bit [31:0] h = seed ^ (32'(row) * 32'h9E37_79B9) ^ (32'(i) * 32'h85EB_CA6B);
    if (h == 0) h = 1;
    repeat (16) h = (h >> 1) ^ (h[0] ? 32'h8020_0003 : 32'h0);
    return h[15:0];
  endfunction

  function automatic bit [15:0] f2b_stochastic(bit [31:0] x, bit [15:0] r);
    bit [31:0] sum;
    if (x[30:23] == 8'hff && x[22:0] != 0) return TbBf16QNaN;
    sum = {1'b0, x[30:0]} + 32'(r);
    return {x[31], sum[30:16]};
  endfunction

  // sum of squares of a gradient: blocks of 16 as balanced trees, then the block sums in order
  function automatic bit [31:0] sum_squares(bit [31:0] g[]);
    bit [31:0] total = 0;
    int blocks = (g.size() + 15) / 16;
    for (int k = 0; k < blocks; k++) begin
      bit [31:0] level[16];
      for (int i = 0; i < 16; i++) begin
        int n = 16 * k + i;
        level[i] = n < g.size() ? f32_mul(g[n], g[n]) : 32'h0;
      end
      for (int width = 8; width >= 1; width = width / 2)
        for (int i = 0; i < width; i++) level[i] = f32_add(level[2*i], level[2*i+1]);
      total = k == 0 ? level[0] : f32_add(total, level[0]);
    end
    return total;
  endfunction

  function automatic bit [31:0] dequant(int q, bit [15:0] scale, bit [15:0] bias);
    return f32_add(f32_mul(i2f(q), h2f(scale)), h2f(bias));
  endfunction

  function automatic bit [31:0] out_convert(bit [31:0] a, int out_fmt);
    case (out_fmt)
      TbOutBf16: return 32'(f2b(a));
      TbOutFp16: return 32'(f2h(a));
      default: return a;
    endcase
  endfunction

  function automatic real out_to_real(bit [31:0] v, int out_fmt);
    case (out_fmt)
      TbOutBf16: return f2r(b2f(v[15:0]));
      TbOutFp16: return f2r(h2f(v[15:0]));
      default: return f2r(v);
    endcase
  endfunction

  function automatic int out_bytes(int out_fmt);
    return out_fmt == TbOutFp32 ? 4 : 2;
  endfunction

  // row bytes to binary32 elements
  function automatic void decode_row(int fmt, int dim, bit [7:0] bytes[], output bit [31:0] vals[]);
    vals = new[dim];
    case (fmt)
      TbFmtFp32:
      for (int i = 0; i < dim; i++) vals[i] = {bytes[4*i+3], bytes[4*i+2], bytes[4*i+1], bytes[4*i]};
      TbFmtBf16: for (int i = 0; i < dim; i++) vals[i] = b2f({bytes[2*i+1], bytes[2*i]});
      TbFmtFp16: for (int i = 0; i < dim; i++) vals[i] = h2f({bytes[2*i+1], bytes[2*i]});
      TbFmtInt8: begin
        bit [15:0] scale = {bytes[dim+1], bytes[dim]};
        bit [15:0] bias = {bytes[dim+3], bytes[dim+2]};
        for (int i = 0; i < dim; i++) vals[i] = dequant(int'($signed(bytes[i])), scale, bias);
      end
      default: begin
        int half_dim = dim / 2;
        bit [15:0] scale = {bytes[half_dim+1], bytes[half_dim]};
        bit [15:0] bias = {bytes[half_dim+3], bytes[half_dim+2]};
        for (int i = 0; i < dim; i++) begin
          bit [3:0] nibble = (i % 2 == 0) ? bytes[i/2][3:0] : bytes[i/2][7:4];
          vals[i] = dequant(int'($signed(nibble)), scale, bias);
        end
      end
    endcase
  endfunction

  class mrb_tbl_desc;
    longint unsigned base;
    longint unsigned rows;
    int dim;
    int fmt;
    int stride;

    function mrb_tbl_desc copy();
      mrb_tbl_desc d = new();
      d.base = base;
      d.rows = rows;
      d.dim = dim;
      d.fmt = fmt;
      d.stride = stride;
      return d;
    endfunction

    function bit valid();
      if (dim < 8 || dim > 512 || dim % 8 != 0 || fmt > TbFmtInt4) return 0;
      return stride % 64 == 0 && stride >= row_size(fmt, dim);
    endfunction

    // a bag on a descriptor that is not valid is carried with dimension 8
    function int vec_dim();
      return valid() ? dim : 8;
    endfunction

    function longint unsigned row_addr(longint unsigned row);
      return (base & 64'hffff_ffff_ffc0) + row * longint'(stride);
    endfunction

    function bit same(mrb_tbl_desc other);
      return base == other.base && rows == other.rows && dim == other.dim && fmt == other.fmt && stride == other.stride;
    endfunction
  endclass

  typedef enum int {
    SegUpdate,
    SegSkip,
    SegGradError,
    SegReadError,
    SegWriteError,
    SegAfterStop
  } seg_status_e;

  // what a gradient job does to each row, worked out when its doorbell is written
  class mrb_grad_plan;
    seg_status_e status[$];
    longint unsigned row_addr[$];
    longint unsigned state_addr[$];
    bit [7:0] old_row[$][];
    bit [7:0] new_row[$][];
    bit [31:0] old_state[$];
    bit [31:0] new_state[$];
    int stop_segment = -1;
    int code;
    int first_bad = -1;
  endclass

  typedef class mrb_patch;

  class mrb_job;
    int queue;
    int table_id;
    int op = 1;
    int pool = TbPoolSum;
    int order = TbOrderArrival;
    int oor = TbOorZero;
    int out_fmt = TbOutFp32;
    bit idx64;
    bit off64;
    bit [31:0] tag;
    longint unsigned offsets[$];
    longint indices[$];
    bit [31:0] weights[$];
    int num_bags_field = -1;
    bit [31:0] ctrl_override;
    bit use_ctrl_override;

    // training variant
    int optimizer;
    bit [31:0] lr;
    bit [31:0] eps;
    bit [31:0] seed;
    longint seg_rows[$];
    longint unsigned out_addr;
    longint unsigned grad_addr;
    longint unsigned rows_addr;
    longint unsigned state_addr;
    int grad_dim;
    bit [511:0] vec_lines[int];
    bit [63:0] vec_mask[int];
    bit bag_werr[int];
    bit bag_live[int];
    longint unsigned bag_cycle[int];
    int writes_in_flight;
    int lowest_write_error;
    int lowest_optim_error;
    bit record_lost;
    longint unsigned record_cycle;
    mrb_grad_plan plan;
    mrb_patch grad_patches[$];
    longint unsigned unchecked[$];

    // placed by the host
    longint unsigned desc_addr;
    longint unsigned off_addr;
    longint unsigned idx_addr;
    longint unsigned wgt_addr;
    int ring_index;
    longint unsigned doorbell_cycle;
    int min_version;

    // checker state
    bit planned;
    bit rejected;
    bit desc_error;
    int aux_code;
    int aux_lo;
    int aux_hi;
    int stop_lo;
    int actual_stop;
    int stop_bag;
    int stop_code;
    bit stop_dispatched;
    int next_bag;
    int lowest_row_error;
    longint first_version;
    longint first_versions[$];
    bit done;

    function new();
      offsets.push_back(0);
      lowest_row_error = -1;
      first_version = -1;
      stop_bag = -1;
      actual_stop = -1;
      lowest_write_error = -1;
      lowest_optim_error = -1;
    endfunction

    function void add_bag(longint rows[$], bit [31:0] wts[$] = {});
      foreach (rows[i]) begin
        indices.push_back(rows[i]);
        weights.push_back(i < wts.size() ? wts[i] : 32'h3f80_0000);
      end
      offsets.push_back(offsets[$] + rows.size());
    endfunction

    function int num_bags();
      return num_bags_field >= 0 ? num_bags_field : offsets.size() - 1;
    endfunction

    function bit [31:0] ctrl();
      if (use_ctrl_override) return ctrl_override;
      return 32'(op) | (32'(pool) << 4) | (32'(order) << 6) | (32'(oor) << 8) | (32'(idx64) << 10) |
             (32'(off64) << 11) | (32'(out_fmt) << 12) | (32'(optimizer) << 14) | (32'(table_id) << 16);
    endfunction

    function bit fields_valid(bit train = 0);
      bit [31:0] c = ctrl();
      if (train && c[3:0] == 2) return c[5:4] != TbPoolMax && c[9:8] != 3 && num_bags() <= (1 << 20);
      return c[3:0] == 1 && c[9:8] != 3 && c[13:12] != 3 && num_bags() <= (1 << 20);
    endfunction

    // vector size in the output array
    function longint unsigned out_stride(int dim);
      return longint'((dim * (out_fmt == TbOutFp32 ? 4 : 2) + 63) / 64 * 64);
    endfunction

    function int bag_rows(int b);
      return int'(offsets[b+1] - offsets[b]);
    endfunction
  endclass

  class mrb_bag_result;
    bit abort;
    bit row_error;
    int count;
    int rows;
    bit [31:0] acc[];
    real sum[];
    real abs_sum[];
    real finite_positive[];
    real finite_negative[];
    bit special[];
  endclass

  class mrb_patch;
    longint unsigned addr;
    bit [7:0] old_data[];
    bit [7:0] new_data[];
    longint unsigned lock_cycle;
    longint unsigned release_cycle;
    bit released;
  endclass

  class mrb_ref_model;
    mrb_mem_store store;
    mrb_tbl_desc shadow[64];
    mrb_tbl_desc versions[64][$];
    longint acked[64];
    mrb_patch patches[$];
    bit train;
    bit [7:0] row_image[longint unsigned][];
    bit [31:0] state_image[longint unsigned];

    function new();
      store = mrb_mem_store::get();
      reset();
    endfunction

    function void reset();
      mrb_tbl_desc zero = new();
      for (int t = 0; t < 64; t++) begin
        shadow[t] = zero.copy();
        versions[t].delete();
        versions[t].push_back(zero.copy());
        acked[t] = 0;
      end
      patches.delete();
      row_image.delete();
      state_image.delete();
    endfunction

    function void read_bytes(longint unsigned addr, int n, output bit [7:0] bytes[]);
      bytes = new[n];
      foreach (bytes[i]) bytes[i] = store.read_byte(addr + i);
    endfunction

    // segment gradient: WSUM of the gradient vectors in entry order
    function void grad_of(mrb_job j, int s, int dim, output bit [31:0] g[], output bit read_error);
      longint unsigned stride = longint'((4 * dim + 63) / 64 * 64);
      bit first = 1;
      g = new[dim];
      read_error = 0;
      foreach (g[i]) g[i] = 0;
      for (longint unsigned k = j.offsets[s]; k < j.offsets[s+1]; k++) begin
        longint unsigned vec = j.grad_addr + longint'(j.indices[k]) * stride;
        if (store.range_in_error(vec, 4 * dim)) read_error = 1;
        for (int i = 0; i < dim; i++) begin
          bit [31:0] term = f32_mul(j.weights[k], store.read32(vec + 4 * i));
          g[i] = first ? term : f32_add(g[i], term);
        end
        first = 0;
      end
    endfunction

    // new row bytes and state word of one optimizer step
    function void optim_step(mrb_job j, mrb_tbl_desc d, longint unsigned row, bit [7:0] old_row[], bit [31:0] g[],
                             bit [31:0] old_state, output bit [7:0] new_row[], output bit [31:0] new_state);
      bit [31:0] w[];
      bit [31:0] f = j.lr;
      decode_row(d.fmt, d.dim, old_row, w);
      new_row = new[old_row.size()];
      new_state = old_state;
      if (j.optimizer == 1) begin
        bit [31:0] m = f32_mul(sum_squares(g), f32_recip(d.dim));
        new_state = f32_add(old_state, m);
        f = f32_div(j.lr, f32_add(f32_sqrt(new_state), j.eps));
      end
      for (int i = 0; i < d.dim; i++) begin
        bit [31:0] u = f32_mul(f, g[i]);
        bit [31:0] x = f32_sub(w[i], u);
        case (d.fmt)
          TbFmtFp32: for (int b = 0; b < 4; b++) new_row[4*i+b] = x[8*b+:8];
          TbFmtFp16: {new_row[2*i+1], new_row[2*i]} = f2h(x);
          default: {new_row[2*i+1], new_row[2*i]} = f2b_stochastic(x, sr_random(j.seed, row, i));
        endcase
      end
    endfunction

    // plan a gradient job against version d, starting from the rows that earlier planned jobs leave
    function void plan_grad(mrb_job j, mrb_tbl_desc d);
      mrb_grad_plan plan = new();
      j.plan = plan;
      plan.code = CodeNone;
      for (int s = 0; s < j.num_bags(); s++) begin
        longint row = j.seg_rows[s];
        longint unsigned addr;
        longint unsigned state_addr = j.state_addr + 4 * longint'(row);
        int n = row_size(d.fmt, d.dim);
        bit [7:0] old_row[];
        bit [7:0] new_row[];
        bit [31:0] old_state;
        bit [31:0] new_state;
        bit [31:0] g[];
        bit grad_error;
        seg_status_e status = SegUpdate;
        if (plan.stop_segment >= 0) status = SegAfterStop;
        else if (row < 0 || longint'(row) >= longint'(d.rows)) begin
          status = SegSkip;
          if (j.oor == TbOorAbort) begin
            plan.stop_segment = s;
            plan.code = CodeIndexRange;
            if (plan.first_bad < 0) plan.first_bad = s;
          end
        end
        addr = status == SegUpdate ? d.row_addr(row) : 0;
        plan.row_addr.push_back(addr);
        plan.state_addr.push_back(state_addr);
        if (status != SegUpdate) begin
          plan.status.push_back(status);
          plan.old_row.push_back(old_row);
          plan.new_row.push_back(old_row);
          plan.old_state.push_back(0);
          plan.new_state.push_back(0);
          continue;
        end
        if (row_image.exists(addr)) old_row = row_image[addr];
        else read_bytes(addr, n, old_row);
        old_state = 0;
        if (j.optimizer == 1) old_state = state_image.exists(state_addr) ? state_image[state_addr] : store.read32(state_addr);
        grad_of(j, s, d.dim, g, grad_error);
        optim_step(j, d, longint'(row), old_row, g, old_state, new_row, new_state);
        if (grad_error) status = SegGradError;
        else if (store.range_in_error(addr, n) || (j.optimizer == 1 && store.range_in_error(state_addr, 4)))
          status = SegReadError;
        else if (store.write_resp_of(addr, (n + 63) / 64 * 64) != 0 ||
                 (j.optimizer == 1 && store.write_resp_of(state_addr & ~64'h3f, 64) != 0))
          status = SegWriteError;
        if (status == SegGradError || status == SegReadError) begin
          new_row = old_row;
          new_state = old_state;
        end
        if (status != SegUpdate && plan.first_bad < 0) plan.first_bad = s;
        if (status == SegGradError && plan.code != CodeIndexRange) plan.code = CodeRowRead;
        if ((status == SegReadError || status == SegWriteError) && (plan.code == CodeNone))
          plan.code = CodeOptimMem;
        plan.status.push_back(status);
        plan.old_row.push_back(old_row);
        plan.new_row.push_back(new_row);
        plan.old_state.push_back(old_state);
        plan.new_state.push_back(new_state);
        row_image[addr] = new_row;
        if (j.optimizer == 1) state_image[state_addr] = new_state;
      end
    endfunction

    function longint latest(int t);
      return versions[t].size() - 1;
    endfunction

    function mrb_tbl_desc active(int t);
      return versions[t][$];
    endfunction

    function void stage(int t, mrb_tbl_desc d);
      shadow[t] = d.copy();
    endfunction

    function longint commit_written(int t);
      versions[t].push_back(shadow[t].copy());
      return latest(t);
    endfunction

    function void commit_acked(int t, longint version);
      if (version != latest(t)) tb_error($sformatf("table %0d commit acknowledged version %0d, expected %0d", t, version, latest(t)));
      acked[t] = version;
    endfunction

    function void row_bytes_of(mrb_tbl_desc d, longint unsigned row, int use_old, output bit [7:0] bytes[]);
      longint unsigned addr = d.row_addr(row);
      int n = row_size(d.fmt, d.dim);
      bit [511:0] line;
      foreach (patches[i]) if (patches[i].addr == addr) begin
        bytes = use_old ? patches[i].old_data : patches[i].new_data;
        return;
      end
      bytes = new[n];
      for (int i = 0; i < n; i++) begin
        if (i % 64 == 0) line = store.read_line(addr + i);
        bytes[i] = line[8*(i%64)+:8];
      end
    endfunction

    function bit bag_has_patch(mrb_job j, int b, mrb_tbl_desc d);
      for (longint unsigned k = j.offsets[b]; k < j.offsets[b+1]; k++) begin
        longint idx = j.indices[k];
        if (idx < 0 || longint'(idx) >= longint'(d.rows)) continue;
        foreach (patches[i]) if (patches[i].addr == d.row_addr(idx)) return 1;
      end
      return 0;
    endfunction

    function mrb_patch bag_patch(mrb_job j, int b, mrb_tbl_desc d);
      for (longint unsigned k = j.offsets[b]; k < j.offsets[b+1]; k++) begin
        longint idx = j.indices[k];
        if (idx < 0 || longint'(idx) >= longint'(d.rows)) continue;
        foreach (patches[i]) if (patches[i].addr == d.row_addr(idx)) return patches[i];
      end
      return null;
    endfunction

    // first stop of dispatch in bag order; a read error injected by a test stops somewhere in [aux_lo, aux_hi]
    function void plan_job(mrb_job j, mrb_tbl_desc d);
      j.planned = 1;
      plan_fixed_stop(j, d);
      if (!j.rejected && j.aux_code != 0 && (j.stop_bag < 0 || j.aux_hi < j.stop_bag)) begin
        j.stop_code = j.aux_code;
        j.stop_bag = j.aux_hi;
        j.stop_dispatched = j.aux_code != CodeOffsetRead;
        j.stop_lo = j.aux_lo;
      end else j.stop_lo = j.stop_bag;
    endfunction

    function void plan_fixed_stop(mrb_job j, mrb_tbl_desc d);
      j.stop_bag = -1;
      j.rejected = j.desc_error || !j.fields_valid(train);
      if (j.rejected) begin
        j.stop_code = j.desc_error ? CodeDescRead : CodeBadDesc;
        return;
      end
      if (j.num_bags() > 0 && !d.valid()) begin
        j.stop_bag = 0;
        j.stop_code = CodeBadDesc;
        j.stop_dispatched = 1;
        return;
      end
      for (int b = 0; b < j.num_bags(); b++) begin
        if (j.offsets[b+1] < j.offsets[b] || j.offsets[b+1] - j.offsets[b] > 65535) begin
          j.stop_bag = b;
          j.stop_code = CodeBadOffsets;
          j.stop_dispatched = 0;
          return;
        end
        if (j.oor == TbOorAbort)
          for (longint unsigned k = j.offsets[b]; k < j.offsets[b+1]; k++)
            if (j.indices[k] < 0 || longint'(j.indices[k]) >= longint'(d.rows)) begin
              j.stop_bag = b;
              j.stop_code = CodeIndexRange;
              j.stop_dispatched = 1;
              return;
            end
      end
    endfunction

    function mrb_bag_result eval_bag(mrb_job j, int b, mrb_tbl_desc d, int use_old, bit need_acc);
      mrb_bag_result r = new();
      bit [31:0] cache[longint unsigned][];
      bit [31:0] zero_row[] = new[d.dim];
      bit first = 1;
      r.rows = j.bag_rows(b);
      r.acc = new[d.dim];
      r.sum = new[d.dim];
      r.abs_sum = new[d.dim];
      r.finite_positive = new[d.dim];
      r.finite_negative = new[d.dim];
      r.special = new[d.dim];
      foreach (zero_row[i]) zero_row[i] = 0;
      foreach (r.acc[i]) begin
        r.acc[i] = 0;
        r.sum[i] = 0.0;
        r.abs_sum[i] = 0.0;
        r.finite_positive[i] = 0.0;
        r.finite_negative[i] = 0.0;
        r.special[i] = 0;
      end
      for (longint unsigned k = j.offsets[b]; k < j.offsets[b+1]; k++) begin
        longint idx = j.indices[k];
        bit [31:0] vals[];
        bit is_zero = 0;
        if (idx < 0 || longint'(idx) >= longint'(d.rows)) begin
          if (j.oor == TbOorSkip) continue;
          if (j.oor == TbOorAbort) begin
            r.abort = 1;
            continue;
          end
          is_zero = 1;
          vals = zero_row;
        end else begin
          longint unsigned addr = d.row_addr(idx);
          if (!cache.exists(addr)) begin
            bit [7:0] bytes[];
            row_bytes_of(d, idx, use_old, bytes);
            decode_row(d.fmt, d.dim, bytes, cache[addr]);
          end
          vals = cache[addr];
          if (store.range_in_error(addr, 64 * row_beat_count(d.fmt, d.dim))) r.row_error = 1;
        end
        r.count++;
        for (int i = 0; i < d.dim; i++) begin
          bit [31:0] term = vals[i];
          if (j.pool == TbPoolWsum) term = is_zero ? 32'h0 : f32_mul(j.weights[k], vals[i]);
          if (term[30:23] == 8'hff) r.special[i] = 1;
          else if (term[31]) r.finite_negative[i] -= f2r(term);
          else r.finite_positive[i] += f2r(term);
          r.sum[i] += f2r(term);
          r.abs_sum[i] += (f2r(term) < 0) ? -f2r(term) : f2r(term);
          if (need_acc || r.special[i]) begin
            if (first) r.acc[i] = term;
            else if (j.pool == TbPoolMax) r.acc[i] = f32_max(r.acc[i], term);
            else r.acc[i] = f32_add(r.acc[i], term);
          end
        end
        first = 0;
      end
      if (j.pool == TbPoolMean && r.count > 0) begin
        bit [31:0] rc = f32_recip(r.count);
        foreach (r.acc[i]) r.acc[i] = f32_mul(r.acc[i], rc);
      end

      // a NaN taken unchanged from a lone row leaves in its canonical form too
      foreach (r.acc[i]) if (fp_unpack(64'(r.acc[i]), 8, 23).cls == ClsNaN) r.acc[i] = TbFp32QNaN;
      return r;
    endfunction

    // An infinite term and finite terms of the other sign that overflow in some arrival order give NaN.
    function bit arrival_nan(mrb_bag_result r, int i, bit [31:0] seen, int out_fmt);
      real largest = f2r(32'h7f7f_ffff);
      real growth = 1.0 + real'(r.rows + 1) * (2.0 ** -24);
      bit [31:0] nan_bits = out_convert(TbFp32QNaN, out_fmt);
      if (seen != nan_bits) return 0;
      if (r.acc[i] == 32'h7f80_0000) return r.finite_negative[i] * growth > largest;
      if (r.acc[i] == 32'hff80_0000) return r.finite_positive[i] * growth > largest;
      return 0;
    endfunction

    // empty string when the packet holds an allowed result
    function string compare(mrb_job j, mrb_bag_result r, mrb_packet p, int dim);
      int w = out_bytes(j.out_fmt);
      bit exact_mode = j.order == TbOrderDeterministic || j.pool == TbPoolMax;
      bit [31:0] rc = (r.count > 0) ? f32_recip(r.count) : 32'h0;
      for (int i = 0; i < dim; i++) begin
        bit [31:0] seen = (w == 4) ? p.word_at(4 * i) : 32'(p.half_at(2 * i));
        bit [31:0] expect_bits;
        if (r.count == 0) expect_bits = 0;
        else if (!exact_mode && r.special[i] && arrival_nan(r, i, seen, j.out_fmt)) continue;
        else if (exact_mode || r.special[i]) expect_bits = out_convert(r.acc[i], j.out_fmt);
        else begin
          real bound = real'(r.rows + 1) * (2.0 ** -24) * r.abs_sum[i];
          bit [31:0] lo = r2f_up(r.sum[i] - bound);
          bit [31:0] hi = r2f_down(r.sum[i] + bound);
          real seen_real = out_to_real(seen, j.out_fmt);
          real largest = f2r(32'h7f7f_ffff);
          real growth = 1.0 + real'(r.rows + 1) * (2.0 ** -24);
          real positive = (r.abs_sum[i] + r.sum[i]) / 2.0;
          real negative = (r.abs_sum[i] - r.sum[i]) / 2.0;
          bit may_rise = positive * growth > largest;
          bit may_fall = negative * growth > largest;
          real lo_real;
          real hi_real;

          // a partial sum overflows in some arrival order once the terms of one sign pass the largest binary32
          if (seen_real > largest && may_rise) continue;
          if (seen_real < -largest && may_fall) continue;
          if (seen_real != seen_real && may_rise && may_fall) continue;

          if (j.pool == TbPoolMean) begin
            lo = f32_mul(lo, rc);
            hi = f32_mul(hi, rc);
          end
          lo_real = out_to_real(out_convert(lo, j.out_fmt), j.out_fmt);
          hi_real = out_to_real(out_convert(hi, j.out_fmt), j.out_fmt);
          if (seen_real != seen_real || seen_real < lo_real || seen_real > hi_real)
            return $sformatf("element %0d: 0x%0h is outside [%g, %g] (float64 sum %g)", i, seen, lo_real, hi_real, r.sum[i]);
          continue;
        end
        if (seen != expect_bits) return $sformatf("element %0d: expected 0x%0h, seen 0x%0h", i, expect_bits, seen);
      end
      return "";
    endfunction
  endclass

  class mrb_scoreboard;
    mrb_ref_model model;
    mrb_job pending[16][$];
    longint last_version[16][64];
    int vectors_checked;
    int records_checked;
    int jobs_expected[16];
    int jobs_done[16];
    mrb_packet dump_packets[$];
    mrb_job dump_jobs[$];
    bit dumping;
    bit probing;
    int probe_fails;

    function new(mrb_ref_model model);
      this.model = model;
      reset();
    endfunction

    function void reset();
      foreach (pending[q]) pending[q].delete();
      jobs_expected = '{default: 0};
      jobs_done = '{default: 0};
      foreach (last_version[q, t]) last_version[q][t] = 0;
    endfunction

    function void expect_job(mrb_job j);
      pending[j.queue].push_back(j);
      jobs_expected[j.queue]++;
    endfunction

    function int outstanding();
      int n = 0;
      foreach (pending[q]) n += pending[q].size();
      return n;
    endfunction

    function void fail(mrb_job j, string msg);
      if (probing) begin
        probe_fails++;
        return;
      end
      tb_error($sformatf("queue %0d job tag 0x%0h: %s", j.queue, j.tag, msg));
    endfunction

    function void packet(mrb_packet p);
      mrb_job j;
      if (pending[p.tid].size() == 0) begin
        tb_error($sformatf("queue %0d: packet with no job pending (user 0x%0h)", p.tid, p.user));
        return;
      end
      j = pending[p.tid][0];
      if (!j.planned) model.plan_job(j, model.versions[j.table_id][j.min_version]);
      if (p.is_record()) begin
        check_record(j, p);
        void'(pending[p.tid].pop_front());
        jobs_done[p.tid]++;
      end else begin
        check_vector(j, p);
      end
    endfunction

    function bit model_row_error(mrb_job j, int b);
      mrb_bag_result r = model.eval_bag(j, b, model.versions[j.table_id][j.min_version], 0, 0);
      return r.row_error;
    endfunction

    function void check_vector(mrb_job j, mrb_packet p);
      int b = j.next_bag;
      mrb_tbl_desc d = model.versions[j.table_id][j.min_version];
      int beats = (d.vec_dim() * out_bytes(j.out_fmt) + 63) / 64;
      int tail = (d.vec_dim() * out_bytes(j.out_fmt)) % 64;
      bit [63:0] last_keep = tail == 0 ? '1 : (64'd1 << tail) - 1;
      j.next_bag++;
      if (j.rejected) begin
        fail(j, $sformatf("vector for bag %0d of a rejected job", p.bag()));
        return;
      end
      if (p.bag() != b) fail(j, $sformatf("vector for bag %0d, expected bag %0d", p.bag(), b));
      if (b >= j.num_bags()) begin
        fail(j, $sformatf("vector for bag %0d beyond %0d bags", b, j.num_bags()));
        return;
      end
      if (j.stop_bag >= 0 && !j.stop_dispatched && b >= j.stop_bag) begin
        fail(j, $sformatf("bag %0d output after dispatch stopped by bag %0d", b, j.stop_bag));
        return;
      end
      if ((p.data.size() != beats || p.keep[$] != last_keep) && !shape_length(j, b, p))
        fail(j, $sformatf("bag %0d: %0d beats with last TKEEP 0x%0h, expected %0d and 0x%0h", b, p.data.size(),
                          p.keep[$], beats, last_keep));
      if (!d.valid() && !p.error()) begin
        fail(j, $sformatf("bag %0d on a descriptor that is not valid not marked in error", b));
        return;
      end

      // after the stop a bag is in error, or normal with its correct vector when its rows were all issued
      if (j.actual_stop >= 0 && b > j.actual_stop) begin
        if (p.error()) return;
      end else if (j.stop_dispatched && b >= j.stop_lo && b <= j.stop_bag && p.error() && !model_row_error(j, b)) begin
        j.actual_stop = b;
        return;
      end else if (b == j.stop_bag && j.stop_dispatched) begin
        if (!p.error()) fail(j, $sformatf("bag %0d not marked in error (code 0x%0h)", b, j.stop_code));
        j.actual_stop = b;
        return;
      end
      match_candidates(j, b, p);
      vectors_checked++;
      if (dumping) begin
        dump_packets.push_back(p);
        dump_jobs.push_back(j);
      end
    endfunction

    // A bag in error from a commit in mid-job takes the length of a later version, of one that is not valid where
    // the stop is BAD_DESC and of one with another dimension where it is SHAPE_CHANGE.
    function bit shape_length(mrb_job j, int b, mrb_packet p);
      mrb_tbl_desc first = model.versions[j.table_id][j.min_version];
      if (!(j.stop_code inside {CodeShapeChange, CodeBadDesc}) || b < j.stop_bag || !p.error()) return 0;
      for (longint v = j.min_version; v <= model.latest(j.table_id); v++) begin
        mrb_tbl_desc d = model.versions[j.table_id][v];
        int bytes = d.vec_dim() * out_bytes(j.out_fmt);
        bit [63:0] keep = bytes % 64 == 0 ? '1 : (64'd1 << (bytes % 64)) - 1;
        if (j.stop_code == CodeBadDesc && d.valid()) continue;
        if (j.stop_code == CodeShapeChange && (!d.valid() || d.dim == first.dim)) continue;
        if (p.data.size() == (bytes + 63) / 64 && p.keep[$] == keep) return 1;
      end
      return 0;
    endfunction

    function void match_candidates(mrb_job j, int b, mrb_packet p);
      longint lo_version = j.min_version;
      longint hi_version = model.latest(j.table_id);
      string first_diff = "";
      bit matched = 0;
      if (last_version[j.queue][j.table_id] > lo_version) lo_version = last_version[j.queue][j.table_id];
      for (longint v = lo_version; v <= hi_version; v++) begin
        mrb_tbl_desc d = model.versions[j.table_id][v];
        mrb_patch patch;
        if (!d.valid()) continue;
        patch = model.bag_patch(j, b, d);
        for (int use_old = 0; use_old < 2; use_old++) begin
          mrb_bag_result r;
          string diff;
          if (use_old && patch == null) continue;
          if (patch != null) begin
            if (!use_old && p.done_cycle < patch.lock_cycle) continue;
            if (use_old && patch.released && j.doorbell_cycle > patch.release_cycle) continue;
          end
          r = model.eval_bag(j, b, d, use_old, j.order == TbOrderDeterministic || j.pool == TbPoolMax);
          if (r.row_error) begin
            if (!p.error()) diff = "not marked in error after a row read error";
            else diff = "";
            if (diff == "" && (j.lowest_row_error < 0 || b < j.lowest_row_error)) j.lowest_row_error = b;
          end else if (p.error()) diff = "marked in error";
          else diff = model.compare(j, r, p, d.dim);
          if (diff == "") begin
            if (!matched) begin
              last_version[j.queue][j.table_id] = v;
              if (b == 0) j.first_version = v;
            end
            matched = 1;
            if (b != 0) return;
            j.first_versions.push_back(v);
            break;
          end
          if (first_diff == "") first_diff = $sformatf("version %0d%s: %s", v, use_old ? " old row" : "", diff);
        end
      end
      if (matched) return;
      fail(j, $sformatf("bag %0d (%0d rows) %s", b, j.bag_rows(b), first_diff == "" ? "matches no allowed version" : first_diff));
    endfunction

    function void check_record(mrb_job j, mrb_packet p);
      int code;
      int first_bad;
      int done = j.next_bag;
      bit [31:0] field[16];
      records_checked++;
      for (int i = 0; i < 16; i++) field[i] = p.word_at(4 * i);
      if (p.data.size() != 1 || p.keep[0] != '1) fail(j, "record is not one full beat");
      if (p.bag() != 0) fail(j, "record TUSER bag field not zero");
      if (j.rejected) begin
        code = j.stop_code;
        first_bad = -2;
      end else if (j.stop_bag >= 0) begin
        int stop = j.stop_dispatched ? (j.actual_stop >= 0 ? j.actual_stop : j.stop_bag) : done;
        code = j.stop_code;
        first_bad = stop;
        if (j.lowest_row_error >= 0 && j.lowest_row_error < first_bad) first_bad = j.lowest_row_error;
        if (stop < j.stop_lo || stop > j.stop_bag || (j.stop_dispatched ? done <= stop : done != stop))
          fail(j, $sformatf("%0d vectors before the record, dispatch stop expected in bags %0d to %0d", done,
                            j.stop_lo, j.stop_bag));
      end else begin
        code = j.lowest_row_error >= 0 ? CodeRowRead : CodeNone;
        first_bad = j.lowest_row_error;
        if (done != j.num_bags()) fail(j, $sformatf("record after %0d of %0d vectors", done, j.num_bags()));
      end
      if (!j.rejected) begin
        if (code == CodeNone && j.lowest_optim_error >= 0) code = CodeOptimMem;
        if (code == CodeNone && j.lowest_write_error >= 0) code = CodeOutWrite;
        if (j.lowest_optim_error >= 0 && (first_bad < 0 || j.lowest_optim_error < first_bad))
          first_bad = j.lowest_optim_error;
        if (j.lowest_write_error >= 0 && (first_bad < 0 || j.lowest_write_error < first_bad))
          first_bad = j.lowest_write_error;
      end
      if (field[0] != j.tag && !j.desc_error) fail(j, $sformatf("record tag 0x%0h", field[0]));
      if (field[1][7:0] != 8'(code)) fail(j, $sformatf("record error 0x%0h, expected 0x%0h", field[1][7:0], code));
      if (p.error() != (code != 0)) fail(j, $sformatf("record TUSER error %0d with code 0x%0h", p.error(), code));
      if (field[1][15:8] != {4'(j.queue), 4'h0}) fail(j, $sformatf("record byte 5 is 0x%0h, queue in [7:4] expected", field[1][15:8]));
      if (field[1][23:16] != 8'(j.op) && !j.desc_error) fail(j, $sformatf("record op byte 0x%0h", field[1][23:16]));
      if (field[1][31:24] != 0) fail(j, "record byte 7 not zero");
      if (field[2] != 32'(j.ring_index & 16'hffff)) fail(j, $sformatf("record ring index %0d, expected %0d", field[2], j.ring_index));
      if (first_bad == -2) begin
        if (field[3] != 0 && field[3] != NoBag) fail(j, $sformatf("rejected job first bad bag 0x%0h", field[3]));
      end else if (field[3] != (first_bad < 0 ? NoBag : 32'(first_bad)))
        fail(j, $sformatf("record first bad bag 0x%0h, expected 0x%0h", field[3], first_bad < 0 ? NoBag : first_bad));
      if (field[4] != 32'(done)) fail(j, $sformatf("record bags_done %0d, %0d vectors seen", field[4], done));
      if (done > 0 && j.first_versions.size() != 0) begin
        bit known = 0;
        foreach (j.first_versions[i]) if (field[5] == 32'(j.first_versions[i])) known = 1;
        if (!known) fail(j, $sformatf("record version %0d, first bag matches versions %p", field[5], j.first_versions));
      end
      for (int i = 6; i < 16; i++) if (field[i] != 0) fail(j, $sformatf("record word %0d not zero", i));
      j.done = 1;
    endfunction
  endclass

  // training variant: vectors and records are taken from the writes seen by the memory
  class mrb_mem_scoreboard extends mrb_scoreboard;
    longint unsigned cpl_base[16];
    int cpl_log2[16];
    bit cpl_set[16];
    bit [511:0] records[16][$];
    bit record_ok[16][$];
    int records_taken[16];
    int grads_checked;
    int rows_checked;

    function new(mrb_ref_model model);
      super.new(model);
    endfunction

    function void reset();
      super.reset();
      foreach (records[q]) begin
        records[q].delete();
        record_ok[q].delete();
        records_taken[q] = 0;
      end
    endfunction

    function int record_queue(longint unsigned addr);
      for (int q = 0; q < 16; q++)
        if (cpl_set[q] && addr >= cpl_base[q] && addr < cpl_base[q] + (longint'(64) << cpl_log2[q])) return q;
      return -1;
    endfunction

    function int job_dim(mrb_job j);
      return model.versions[j.table_id][j.min_version].vec_dim();
    endfunction

    function mrb_job output_job(longint unsigned addr);
      foreach (pending[q, i]) begin
        mrb_job j = pending[q][i];
        if (j.op == 1 && j.out_addr != 0 && addr >= j.out_addr &&
            addr < j.out_addr + longint'(j.num_bags()) * j.out_stride(job_dim(j)))
          return j;
      end
      return null;
    endfunction

    function bit bag_full(mrb_job j, int b);
      int dim = job_dim(j);
      longint unsigned stride = j.out_stride(dim);
      int bytes = dim * out_bytes(j.out_fmt);
      int first = int'(longint'(b) * stride / 64);
      for (int k = 0; k * 64 < bytes; k++) begin
        int tail = bytes - 64 * k;
        bit [63:0] want = tail >= 64 ? '1 : (64'd1 << tail) - 1;
        if (!j.vec_mask.exists(first + k) || j.vec_mask[first+k] != want) return 0;
      end
      return 1;
    endfunction

    function void write_event(wr_event_t e);
      for (int k = 0; k < e.beats; k++) begin
        longint unsigned addr = e.addr + 64 * k;
        int q = record_queue(addr);
        mrb_job j;
        if (q >= 0) begin
          if (e.beats != 1) tb_error($sformatf("queue %0d: record written by a burst of %0d beats", q, e.beats));
          if (k == 0) record_event(q, e);
          continue;
        end
        j = output_job(addr);
        if (j != null) vector_event(j, addr, e, k);
      end
    endfunction

    function void vector_event(mrb_job j, longint unsigned addr, wr_event_t e, int k);
      longint unsigned stride = j.out_stride(job_dim(j));
      int line = int'((addr - j.out_addr) / 64);
      int b = int'((addr - j.out_addr) / stride);
      if (!e.done) begin
        j.writes_in_flight++;
        return;
      end
      j.writes_in_flight--;
      j.bag_cycle[b] = e.cycle;
      if (e.resp != 0) begin
        j.bag_werr[b] = 1;
        return;
      end
      if (!j.vec_lines.exists(line)) begin
        j.vec_lines[line] = '0;
        j.vec_mask[line] = '0;
      end
      for (int i = 0; i < 64; i++) if (e.strb[k][i]) j.vec_lines[line][8*i+:8] = e.data[k][8*i+:8];
      j.vec_mask[line] |= e.strb[k];
      if (!j.bag_live.exists(b) && bag_full(j, b)) begin
        j.bag_live[b] = 1;
        j.next_bag++;
        vectors_checked++;
      end
    endfunction

    function void record_event(int q, wr_event_t e);
      mrb_job j;
      longint unsigned slot;
      if (pending[q].size() == 0) begin
        tb_error($sformatf("queue %0d: record write at 0x%0h with no job pending", q, e.addr));
        return;
      end
      j = pending[q][0];
      if (!e.done) begin
        if (j.writes_in_flight != 0)
          fail(j, $sformatf("record issued while %0d vector beats still wait for their B response", j.writes_in_flight));
        return;
      end
      slot = cpl_base[q] + 64 * longint'(j.ring_index % (1 << cpl_log2[q]));
      if (e.addr != slot) fail(j, $sformatf("record written at 0x%0h, its entry is at 0x%0h", e.addr, slot));
      if (e.strb[0] != '1) fail(j, $sformatf("record written with WSTRB 0x%0h", e.strb[0]));
      j.record_cycle = e.cycle;
      foreach (j.grad_patches[i]) begin
        j.grad_patches[i].released = 1;
        j.grad_patches[i].release_cycle = e.cycle;
      end
      records[q].push_back(e.data[0]);
      record_ok[q].push_back(e.resp == 0);
      if (e.resp != 0) j.record_lost = 1;
      else if (j.op == 2) begin
        j.planned = 1;
        j.rejected = !j.fields_valid(1);
        check_grad(j, e.data[0]);
      end else begin
        if (!j.planned) model.plan_job(j, model.versions[j.table_id][j.min_version]);
        replay_lookup(j, e.data[0]);
      end
      void'(pending[q].pop_front());
      jobs_done[q]++;
    endfunction

    function bit row_error_any(mrb_job j, int b);
      for (longint v = j.min_version; v <= model.latest(j.table_id); v++)
        if (model.versions[j.table_id][v].valid() &&
            model.eval_bag(j, b, model.versions[j.table_id][v], 0, 0).row_error) return 1;
      return 0;
    endfunction

    // vectors in bag order from the captured writes, then the record, through the stream checks
    function void replay_lookup(mrb_job j, bit [511:0] record);
      int dim = job_dim(j);
      int bytes = dim * out_bytes(j.out_fmt);
      longint unsigned stride = j.out_stride(dim);
      int bags_done = int'(record[159:128]);
      int saved = vectors_checked;
      int count = bags_done < j.num_bags() ? bags_done : j.num_bags();
      mrb_packet rec = new();
      j.next_bag = 0;
      if (bags_done > j.num_bags()) fail(j, $sformatf("record bags_done %0d above %0d bags", bags_done, j.num_bags()));
      foreach (j.vec_mask[line])
        if (longint'(line) * 64 / stride >= longint'(bags_done)) begin
          fail(j, $sformatf("vector of bag %0d written, record bags_done %0d", longint'(line) * 64 / stride, bags_done));
          break;
        end
      if (j.rejected) count = 0;
      for (int b = 0; b < count; b++) begin
        mrb_packet p = new();
        int first = int'(longint'(b) * stride / 64);
        bit flag;
        if (j.bag_werr.exists(b)) begin
          if (j.lowest_write_error < 0 || b < j.lowest_write_error) j.lowest_write_error = b;
          j.next_bag++;
          continue;
        end
        p.tid = j.queue;
        p.done_cycle = j.bag_cycle.exists(b) ? j.bag_cycle[b] : j.record_cycle;
        for (int k = 0; k * 64 < bytes; k++) begin
          int tail = bytes - 64 * k;
          p.data.push_back(j.vec_lines.exists(first + k) ? j.vec_lines[first+k] : '0);
          p.keep.push_back(tail >= 64 ? '1 : (64'd1 << tail) - 1);
        end
        // memory of a vector in error is undefined, so a bag that may be in error and does not match counts as one
        flag = !bag_full(j, b) || (j.stop_dispatched && b == j.stop_bag);
        if (!flag && ((j.stop_bag >= 0 && j.stop_dispatched && b >= j.stop_lo) || row_error_any(j, b))) begin
          p.user = 24'(b) << 2;
          probing = 1;
          probe_fails = 0;
          match_candidates(j, b, p);
          probing = 0;
          flag = probe_fails != 0;
        end
        p.user = (24'(b) << 2) | (24'(flag) << 1);
        check_vector(j, p);
      end
      vectors_checked = saved;
      rec.tid = j.queue;
      rec.data.push_back(record);
      rec.keep.push_back('1);
      rec.user = (24'(record[39:32] != 0) << 1) | 24'h1;
      check_record(j, rec);
    endfunction

    // record and memory of a gradient job against its plan
    function void check_grad(mrb_job j, bit [511:0] record);
      mrb_tbl_desc d = model.versions[j.table_id][j.min_version];
      mrb_grad_plan plan = j.plan;
      int code;
      int first_bad;
      bit [31:0] field[16];
      grads_checked++;
      for (int i = 0; i < 16; i++) field[i] = record[32*i+:32];
      if (j.rejected || !d.valid() || d.fmt >= TbFmtInt8 || plan == null) begin
        code = CodeBadDesc;
        first_bad = -2;
      end else begin
        code = plan.code;
        first_bad = plan.first_bad;
      end
      if (field[0] != j.tag) fail(j, $sformatf("record tag 0x%0h", field[0]));
      if (field[1][7:0] != 8'(code)) fail(j, $sformatf("record error 0x%0h, expected 0x%0h", field[1][7:0], code));
      if (field[1][15:8] != {4'(j.queue), 4'h0}) fail(j, $sformatf("record byte 5 is 0x%0h", field[1][15:8]));
      if (field[1][23:16] != 8'(2)) fail(j, $sformatf("record op byte 0x%0h, expected 2", field[1][23:16]));
      if (field[1][31:24] != 0) fail(j, "record byte 7 not zero");
      if (field[2] != 32'(j.ring_index & 16'hffff)) fail(j, $sformatf("record ring index %0d, expected %0d", field[2], j.ring_index));
      for (int i = 6; i < 16; i++) if (field[i] != 0) fail(j, $sformatf("record word %0d not zero", i));
      if (first_bad == -2) begin
        if (field[3] != 0 && field[3] != NoBag) fail(j, $sformatf("rejected gradient job first bad bag 0x%0h", field[3]));
        return;
      end
      if (field[3] != (first_bad < 0 ? NoBag : 32'(first_bad)))
        fail(j, $sformatf("record first bad bag 0x%0h, expected 0x%0h", field[3], first_bad < 0 ? NoBag : first_bad));
      if (plan.stop_segment >= 0) begin
        if (field[4] < 32'(plan.stop_segment) || field[4] > 32'(j.num_bags()))
          fail(j, $sformatf("record bags_done %0d after a stop at segment %0d", field[4], plan.stop_segment));
      end else if (field[4] != 32'(j.num_bags()))
        fail(j, $sformatf("record bags_done %0d, %0d segments", field[4], j.num_bags()));
      if (longint'(field[5]) < j.min_version || longint'(field[5]) > model.latest(j.table_id))
        fail(j, $sformatf("record version %0d outside %0d to %0d", field[5], j.min_version, model.latest(j.table_id)));
      check_grad_memory(j, d);
    endfunction

    function bit later_update(mrb_job j, longint unsigned addr);
      foreach (pending[q, i])
        if (pending[q][i] != j && pending[q][i].op == 2 && pending[q][i].plan != null)
          foreach (pending[q][i].plan.row_addr[s]) if (pending[q][i].plan.row_addr[s] == addr) return 1;
      return 0;
    endfunction

    function void check_grad_memory(mrb_job j, mrb_tbl_desc d);
      mrb_grad_plan plan = j.plan;
      int n = row_size(d.fmt, d.dim);
      bit last_use[longint unsigned];
      // only the last segment of a row in this job shows in memory
      for (int s = plan.status.size() - 1; s >= 0; s--) begin
        longint unsigned addr = plan.row_addr[s];
        if (plan.status[s] inside {SegSkip, SegAfterStop} || last_use.exists(addr)) continue;
        last_use[addr] = 1;
        if (addr inside {j.unchecked}) continue;
        if (later_update(j, addr)) continue;
        rows_checked++;
        for (int i = 0; i < n; i++) begin
          bit [7:0] seen = model.store.read_byte(addr + i);
          bit [7:0] want = plan.new_row[s][i];
          if (seen == want || (plan.status[s] == SegWriteError && seen == plan.old_row[s][i])) continue;
          fail(j, $sformatf("segment %0d row %0d byte %0d: 0x%0h, expected 0x%0h (old 0x%0h)", s, j.seg_rows[s], i,
                            seen, want, plan.old_row[s][i]));
          break;
        end
        if (j.optimizer == 1) begin
          bit [31:0] seen = model.store.read32(plan.state_addr[s]);
          bit [31:0] want = plan.new_state[s];
          bit [31:0] old = plan.old_state[s];
          bit bad = 0;
          for (int b = 0; b < 4; b++)
            if (seen[8*b+:8] != want[8*b+:8] && !(plan.status[s] == SegWriteError && seen[8*b+:8] == old[8*b+:8])) bad = 1;
          if (bad) fail(j, $sformatf("segment %0d row %0d state 0x%0h, expected 0x%0h (old 0x%0h)", s, j.seg_rows[s], seen,
                                     want, old));
        end
      end
    endfunction
  endclass

endpackage

package mrb_mem_pkg;
  import mrb_pkg::*;
  import mrb_tb_pkg::*;

  // table rows made up from a hash of the address, so large tables need no storage
  class mrb_gen_region;
    longint unsigned base;
    longint unsigned rows;
    int stride;
    int dim;
    int fmt;
    int kind;
    bit [63:0] seed;

    function bit [15:0] gen_half(bit [63:0] h, bit is_bf16);
      bit [15:0] v;
      int exp;
      if (is_bf16) begin
        exp = 127 + int'(h[11:8]) - 8;
        v = {h[15], 8'(exp), h[6:0]};
      end else begin
        exp = 15 + int'(h[11:8] % 4'd10) - 6;
        v = {h[15], 5'(exp), h[9:0]};
      end
      if (kind == 1) begin
        case (h[23:20])
          4'd0: v = {h[15], 15'h0};
          4'd1: v = is_bf16 ? {h[15], 8'h00, h[6:0]} : {h[15], 5'h00, h[9:0]};
          4'd2: v = is_bf16 ? {h[15], 8'hfe, h[6:0]} : {h[15], 5'h1e, h[9:0]};
          default: ;
        endcase
      end
      return v;
    endfunction

    function bit [31:0] gen_fp32(bit [63:0] h);
      bit [31:0] v;
      v = {h[31], 8'(127 + int'(h[43:40]) - 8), h[22:0]};
      if (kind == 1) begin
        case (h[51:48])
          4'd0: v = {h[31], 31'h0};
          4'd1: v = {h[31], 8'h00, h[22:0]};
          4'd2: v = {h[31], 8'h01, h[22:0]};
          4'd3: v = {h[31], 8'hfd, h[22:0]};
          default: ;
        endcase
      end
      return v;
    endfunction

    // scale around 2^-6 and bias around 1 keep quantized sums well inside binary32
    function bit [15:0] gen_scale(bit [63:0] h);
      return {h[40], 5'(15 - 6 + int'(h[34:32])), h[49:40]};
    endfunction

    function bit [15:0] gen_bias(bit [63:0] h);
      return {h[41], 5'(15 - 2 + int'(h[37:35])), h[59:50]};
    endfunction

    function bit [7:0] row_byte(longint unsigned row, int offset);
      bit [63:0] h;
      int elem;
      case (fmt)
        TbFmtFp32: begin
          elem = offset / 4;
          if (elem >= dim) return 8'h00;
          h = hash3(seed, row, elem);
          return 8'(gen_fp32(h) >> (8 * (offset % 4)));
        end
        TbFmtBf16, TbFmtFp16: begin
          elem = offset / 2;
          if (elem >= dim) return 8'h00;
          h = hash3(seed, row, elem);
          return 8'(gen_half(h, fmt == TbFmtBf16) >> (8 * (offset % 2)));
        end
        default: begin
          int data_bytes = (fmt == TbFmtInt8) ? dim : dim / 2;
          if (offset < data_bytes) return 8'(hash3(seed, row, offset));
          if (offset >= data_bytes + 4) return 8'h00;
          h = hash3(seed, row, 64'hffff_ffff);
          if (offset < data_bytes + 2) return 8'(gen_scale(h) >> (8 * (offset - data_bytes)));
          return 8'(gen_bias(h) >> (8 * (offset - data_bytes - 2)));
        end
      endcase
    endfunction

    function bit contains(longint unsigned addr);
      return addr >= base && addr < base + rows * longint'(stride);
    endfunction

    function bit [7:0] byte_at(longint unsigned addr);
      longint unsigned rel = addr - base;
      return row_byte(rel / stride, int'(rel % stride));
    endfunction
  endclass

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit [1:0] resp;
  } err_range_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int port;
    string what;
  } watch_t;

  // bytes a write may touch: count records of the given bytes every stride bytes from base
  typedef struct {
    longint unsigned base;
    longint unsigned count;
    longint unsigned stride;
    longint unsigned bytes;
    string what;
  } write_window_t;

  class mrb_mem_store;
    bit [511:0] lines[longint unsigned];
    mrb_gen_region regions[$];
    err_range_t errors[$];
    err_range_t write_errors[$];
    watch_t watches[$];
    watch_t write_watches[$];
    write_window_t windows[$];
    int row_windows[longint unsigned];

    static mrb_mem_store inst;

    static function mrb_mem_store get();
      if (inst == null) inst = new();
      return inst;
    endfunction

    function void clear();
      lines.delete();
      regions.delete();
      errors.delete();
      write_errors.delete();
      watches.delete();
      write_watches.delete();
      windows.delete();
      row_windows.delete();
    endfunction

    function mrb_gen_region add_region(longint unsigned base, longint unsigned rows, int stride,
                                       int dim, int fmt, int kind, bit [63:0] seed);
      mrb_gen_region region = new();
      region.base = base;
      region.rows = rows;
      region.stride = stride;
      region.dim = dim;
      region.fmt = fmt;
      region.kind = kind;
      region.seed = seed;
      regions.push_front(region);
      return region;
    endfunction

    function bit [511:0] read_line(longint unsigned addr);
      longint unsigned key = addr >> 6;
      bit [511:0] line = '0;
      if (lines.exists(key)) return lines[key];
      foreach (regions[i]) begin
        if (regions[i].contains(key << 6) || regions[i].contains((key << 6) + 63)) begin
          for (int b = 0; b < 64; b++) begin
            longint unsigned a = (key << 6) + b;
            if (regions[i].contains(a)) line[8*b+:8] = regions[i].byte_at(a);
          end
          return line;
        end
      end
      return line;
    endfunction

    function bit [7:0] read_byte(longint unsigned addr);
      bit [511:0] line = read_line(addr);
      return line[8*(addr%64)+:8];
    endfunction

    function void write_byte(longint unsigned addr, bit [7:0] data);
      bit [511:0] line = read_line(addr);
      line[8*(addr%64)+:8] = data;
      lines[addr >> 6] = line;
    endfunction

    function void write32(longint unsigned addr, bit [31:0] data);
      for (int i = 0; i < 4; i++) write_byte(addr + i, data[8*i+:8]);
    endfunction

    function void write64(longint unsigned addr, bit [63:0] data);
      for (int i = 0; i < 8; i++) write_byte(addr + i, data[8*i+:8]);
    endfunction

    function bit [31:0] read32(longint unsigned addr);
      bit [31:0] v;
      for (int i = 0; i < 4; i++) v[8*i+:8] = read_byte(addr + i);
      return v;
    endfunction

    function void add_error(longint unsigned lo, longint unsigned bytes, bit [1:0] resp);
      err_range_t range;
      range.lo = lo;
      range.hi = lo + bytes;
      range.resp = resp;
      errors.push_back(range);
    endfunction

    function bit [1:0] resp_of(longint unsigned addr);
      foreach (errors[i]) if (addr >= errors[i].lo && addr < errors[i].hi) return errors[i].resp;
      return AxiRespOkay;
    endfunction

    function void add_write_error(longint unsigned lo, longint unsigned bytes, bit [1:0] resp);
      err_range_t range;
      range.lo = lo;
      range.hi = lo + bytes;
      range.resp = resp;
      write_errors.push_back(range);
    endfunction

    function bit [1:0] write_resp_of(longint unsigned lo, longint unsigned bytes);
      foreach (write_errors[i])
        if (lo < write_errors[i].hi && lo + bytes > write_errors[i].lo) return write_errors[i].resp;
      return AxiRespOkay;
    endfunction

    function void add_window(longint unsigned base, longint unsigned count, longint unsigned stride,
                             longint unsigned bytes, string what);
      write_window_t window;
      window.base = base;
      window.count = count;
      window.stride = stride;
      window.bytes = bytes;
      window.what = what;
      windows.push_back(window);
    endfunction

    // a row or state word that a gradient job may write, found by its start
    function void add_row_window(longint unsigned base, int bytes);
      if (!row_windows.exists(base) || row_windows[base] < bytes) row_windows[base] = bytes;
    endfunction

    function bit write_allowed(longint unsigned addr);
      longint unsigned word = addr & ~64'h3;
      if (row_windows.exists(word) && addr < word + row_windows[word]) return 1;
      for (int k = 0; k < 32; k++) begin
        longint unsigned start = (addr & ~64'h3f) - 64 * k;
        if (row_windows.exists(start) && addr < start + row_windows[start]) return 1;
      end
      foreach (windows[i]) begin
        longint unsigned rel;
        if (addr < windows[i].base) continue;
        rel = addr - windows[i].base;
        if (rel / windows[i].stride < windows[i].count && rel % windows[i].stride < windows[i].bytes) return 1;
      end
      return 0;
    endfunction

    // writes of a watched range are a failure, for memory of a retired version
    function void add_write_watch(longint unsigned lo, longint unsigned bytes, string what);
      watch_t watch;
      watch.lo = lo;
      watch.hi = lo + bytes;
      watch.what = what;
      write_watches.push_back(watch);
    endfunction

    function void check_write(int port, longint unsigned addr, int bytes);
      foreach (write_watches[i])
        if (addr < write_watches[i].hi && addr + bytes > write_watches[i].lo)
          tb_error($sformatf("port %0d wrote 0x%0h (%0d bytes) inside %s", port, addr, bytes, write_watches[i].what));
    endfunction

    function bit range_in_error(longint unsigned lo, longint unsigned bytes);
      for (longint unsigned a = lo & ~64'h3f; a < lo + bytes; a += 64) if (resp_of(a) != AxiRespOkay) return 1;
      return 0;
    endfunction

    // reads of a watched range are a failure, for rows under a patch lock
    function int add_watch(longint unsigned lo, longint unsigned bytes, string what);
      watch_t watch;
      watch.lo = lo;
      watch.hi = lo + bytes;
      watch.what = what;
      watches.push_back(watch);
      return watches.size() - 1;
    endfunction

    function void drop_watches();
      watches.delete();
    endfunction

    function void check_read(int port, longint unsigned addr, int bytes);
      foreach (watches[i])
        if (addr < watches[i].hi && addr + bytes > watches[i].lo)
          tb_error($sformatf("port %0d read 0x%0h (%0d bytes) inside %s", port, addr, bytes, watches[i].what));
    endfunction
  endclass

  typedef struct {
    longint unsigned addr;
    int beats;
    int next_beat;
    longint unsigned ready_at;
  } rd_txn_t;

  typedef struct {
    longint unsigned addr;
    int beats;
    int id;
    int got;
    bit [511:0] data[4];
    bit [63:0] strb[4];
    bit [1:0] resp;
    longint unsigned ready_at;
    longint unsigned aw_cycle;
  } wr_txn_t;

  // a read beat answered with an error, as the tests see it
  typedef struct {
    longint unsigned cycle;
    longint unsigned addr;
    bit [1:0] resp;
    bit last;
  } rd_error_beat_t;

  // an AR or R handshake of the access log
  typedef struct {
    longint unsigned cycle;
    longint unsigned addr;
  } rd_access_t;

  // read beats returned for one address range
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned beats;
  } beat_range_t;

  // a write as the scoreboard sees it: issued at AW, done at the B handshake
  typedef struct {
    int port;
    bit done;
    longint unsigned addr;
    int beats;
    bit [511:0] data[4];
    bit [63:0] strb[4];
    bit [1:0] resp;
    longint unsigned cycle;
  } wr_event_t;

  class mrb_axi_mem;
    int port;
    mrb_mem_store store;

    // knobs
    int latency = 400;
    int jitter = 32;
    int arready_pct = 80;
    int rgap_pct = 10;
    int interleave_pct = 30;
    int max_outstanding = 256;
    int rready_limit = 20000;
    bit unique_ids = 0;
    int write_latency = 60;
    int write_jitter = 40;
    int awready_pct = 80;
    int wready_pct = 80;
    int max_writes = 64;
    bit write_hold;

    // state
    rd_txn_t per_id[256][$];
    int outstanding;
    axi_rd_rsp_t rsp;
    int burst_id = -1;
    int rready_low;
    int reset_cycles;
    bit reset_reported;
    bit prev_ar_wait;
    axi_ax_t prev_ar;
    bit measuring;
    longint unsigned beats_total;
    longint unsigned beats_window;
    longint unsigned cycles_window;
    longint unsigned ar_total;
    longint unsigned now;

    // request log
    rd_error_beat_t error_beats[$];
    beat_range_t beat_ranges[$];
    bit logging;
    rd_access_t ar_log[$];
    rd_access_t beat_log[$];

    // bursts that touch the hold range wait while holding is set, and go first once it is cleared
    bit holding;
    bit hold_first;
    longint unsigned hold_lo;
    longint unsigned hold_hi;

    // write state
    wr_txn_t aw_order[$];
    wr_txn_t b_pending[$];
    axi_w_t early_w[$];
    bit write_ids[256];
    int writes_outstanding;
    axi_rsp_t wrsp;
    bit wreset_reported;
    bit prev_aw_wait;
    bit prev_w_wait;
    axi_ax_t prev_aw;
    axi_w_t prev_w;
    longint unsigned writes_total;
    longint unsigned write_beats_total;
    longint unsigned write_errors_sent;
    wr_event_t events[$];
    beat_range_t write_ranges[$];

    function new(int port);
      this.port = port;
      store = mrb_mem_store::get();
      drop_all();
    endfunction

    function void drop_all();
      foreach (per_id[i]) per_id[i].delete();
      outstanding = 0;
      rsp = '0;
      holding = 0;
      hold_first = 0;
      burst_id = -1;
      rready_low = 0;
      prev_ar_wait = 0;
      aw_order.delete();
      b_pending.delete();
      early_w.delete();
      write_ids = '{default: 0};
      writes_outstanding = 0;
      wrsp = '0;
      prev_aw_wait = 0;
      prev_w_wait = 0;
    endfunction

    function void fail(string msg);
      tb_error($sformatf("mem%0d: %s", port, msg));
    endfunction

    function void check_ar(axi_ax_t ar);
      longint unsigned addr = longint'(ar.addr);
      if (ar.len > 3) fail($sformatf("ARLEN %0d above 3 at 0x%0h", ar.len, addr));
      if (ar.size != 3'd6) fail($sformatf("ARSIZE %0d at 0x%0h", ar.size, addr));
      if (ar.burst != AxiBurstIncr) fail($sformatf("ARBURST %0d at 0x%0h", ar.burst, addr));
      if (addr[5:0] != 0) fail($sformatf("unaligned ARADDR 0x%0h", addr));
      if ((addr & 64'hfff) + (longint'(ar.len) + 1) * 64 > 4096)
        fail($sformatf("burst at 0x%0h len %0d crosses 4 KiB", addr, ar.len));
      if (ar.cache != 4'b0011) fail($sformatf("ARCACHE %b at 0x%0h", ar.cache, addr));
      if (ar.prot != 0 || ar.qos != 0 || ar.lock != 0) fail($sformatf("ARPROT/ARQOS/ARLOCK not zero at 0x%0h", addr));
      if (unique_ids && per_id[ar.id].size() != 0) fail($sformatf("ARID %0d reused while outstanding", ar.id));
      if (outstanding >= 256) fail("more than 256 reads outstanding");
    endfunction

    function bit in_hold(rd_txn_t txn);
      return txn.addr < hold_hi && txn.addr + 64 * txn.beats > hold_lo;
    endfunction

    function int pick_id();
      int ready_ids[$];
      if (burst_id >= 0 && per_id[burst_id].size() != 0 && !chance(interleave_pct)) return burst_id;
      if (hold_first && !holding)
        for (int i = 0; i < 256; i++)
          if (per_id[i].size() != 0 && per_id[i][0].ready_at <= now && in_hold(per_id[i][0])) return i;
      for (int i = 0; i < 256; i++)
        if (per_id[i].size() != 0 && per_id[i][0].ready_at <= now && !(holding && in_hold(per_id[i][0])))
          ready_ids.push_back(i);
      if (ready_ids.size() == 0) return -1;
      return ready_ids[$urandom % ready_ids.size()];
    endfunction

    function void hold(longint unsigned lo, longint unsigned bytes);
      hold_lo = lo;
      hold_hi = lo + bytes;
      holding = 1;
      hold_first = 1;
    endfunction

    function void release_hold();
      holding = 0;
    endfunction

    function void end_hold();
      holding = 0;
      hold_first = 0;
    endfunction

    // bursts of the hold range whose latency has passed
    function int held_ready();
      int count = 0;
      foreach (per_id[i])
        foreach (per_id[i][k])
          if (per_id[i][k].ready_at <= now && in_hold(per_id[i][k])) count++;
      return count;
    endfunction

    // reads accepted and not yet complete whose burst overlaps [lo, lo + bytes)
    function int reads_in(longint unsigned lo, longint unsigned bytes);
      int count = 0;
      foreach (per_id[i])
        foreach (per_id[i][k])
          if (per_id[i][k].addr < lo + bytes && per_id[i][k].addr + 64 * per_id[i][k].beats > lo) count++;
      return count;
    endfunction

    function int count_beats(longint unsigned lo, longint unsigned bytes);
      beat_range_t range;
      range.lo = lo;
      range.hi = lo + bytes;
      range.beats = 0;
      beat_ranges.push_back(range);
      return beat_ranges.size() - 1;
    endfunction

    // write beats answered OKAY whose burst starts in [lo, lo + bytes)
    function int count_write_beats(longint unsigned lo, longint unsigned bytes);
      beat_range_t range;
      range.lo = lo;
      range.hi = lo + bytes;
      range.beats = 0;
      write_ranges.push_back(range);
      return write_ranges.size() - 1;
    endfunction

    // called at every rising edge with the values just before it, returns the next outputs
    function axi_rd_rsp_t tick(axi_rd_req_t req, bit rst_n);
      now++;
      // one report per reset is enough
      if (!rst_n) begin
        if ((req.ar_valid === 1'b1 || req.r_ready === 1'b1) && !reset_reported && !power_up) begin
          fail($sformatf("%s high during reset", req.ar_valid === 1'b1 ? "ARVALID" : "RREADY"));
          reset_reported = 1;
        end
        drop_all();
        reset_cycles = 0;
        return rsp;
      end
      if (reset_cycles == 0) reset_reported = 0;
      reset_cycles++;
      if (reset_cycles <= 2 && (req.ar_valid === 1'b1 || req.r_ready === 1'b1) && !reset_reported) begin
        fail("ARVALID or RREADY high within two cycles of reset release");
        reset_reported = 1;
      end
      if ($isunknown(req.ar_valid) || $isunknown(req.r_ready)) fail("ARVALID or RREADY unknown");

      if (prev_ar_wait) begin
        if (req.ar_valid !== 1'b1) fail("ARVALID dropped before ARREADY");
        else if (req.ar !== prev_ar) fail("AR payload changed before ARREADY");
      end

      if (measuring) begin
        cycles_window++;
        if (rsp.r_valid && req.r_ready) beats_window++;
      end

      // read data
      if (rsp.r_valid) begin
        if (req.r_ready) begin
          rd_txn_t txn = per_id[rsp.r.id][0];
          longint unsigned beat_addr = txn.addr + 64 * txn.next_beat;
          beats_total++;
          rready_low = 0;
          foreach (beat_ranges[i])
            if (beat_addr >= beat_ranges[i].lo && beat_addr < beat_ranges[i].hi) beat_ranges[i].beats++;
          if (logging) beat_log.push_back('{cycle, beat_addr});
          if (rsp.r.resp != AxiRespOkay) begin
            rd_error_beat_t beat;
            beat.cycle = cycle;
            beat.addr = beat_addr;
            beat.resp = rsp.r.resp;
            beat.last = rsp.r.last;
            error_beats.push_back(beat);
          end
          txn.next_beat++;
          if (txn.next_beat == txn.beats) begin
            void'(per_id[rsp.r.id].pop_front());
            outstanding--;
            burst_id = -1;
          end else begin
            per_id[rsp.r.id][0] = txn;
            burst_id = rsp.r.id;
          end
          rsp.r_valid = 0;
        end else if (++rready_low > rready_limit) begin
          fail($sformatf("RREADY low for %0d cycles with RVALID high", rready_low));
          rready_low = 0;
        end
      end

      // address
      if (req.ar_valid && rsp.ar_ready) begin
        rd_txn_t txn;
        check_ar(req.ar);
        txn.addr = longint'(req.ar.addr);
        txn.beats = int'(req.ar.len) + 1;
        txn.next_beat = 0;
        txn.ready_at = now + latency + (jitter > 0 ? $urandom % (jitter + 1) : 0);
        per_id[req.ar.id].push_back(txn);
        outstanding++;
        ar_total++;
        if (logging) ar_log.push_back('{cycle, txn.addr});
        store.check_read(port, txn.addr, 64 * txn.beats);
      end
      prev_ar_wait = req.ar_valid && !rsp.ar_ready;
      prev_ar = req.ar;

      if (!rsp.r_valid && !chance(rgap_pct)) begin
        int id = pick_id();
        if (id >= 0) begin
          rd_txn_t txn = per_id[id][0];
          longint unsigned addr = txn.addr + 64 * txn.next_beat;
          rsp.r.id = 8'(id);
          rsp.r.data = store.read_line(addr);
          rsp.r.resp = store.resp_of(addr);
          rsp.r.last = txn.next_beat == txn.beats - 1;
          rsp.r_valid = 1;
        end
      end
      rsp.ar_ready = outstanding < max_outstanding && chance(arready_pct);
      return rsp;
    endfunction

    function void check_aw(axi_ax_t aw);
      longint unsigned addr = longint'(aw.addr);
      if (aw.len > 3) fail($sformatf("AWLEN %0d above 3 at 0x%0h", aw.len, addr));
      if (aw.size != 3'd6) fail($sformatf("AWSIZE %0d at 0x%0h", aw.size, addr));
      if (aw.burst != AxiBurstIncr) fail($sformatf("AWBURST %0d at 0x%0h", aw.burst, addr));
      if (addr[5:0] != 0) fail($sformatf("unaligned AWADDR 0x%0h", addr));
      if ((addr & 64'hfff) + (longint'(aw.len) + 1) * 64 > 4096)
        fail($sformatf("write burst at 0x%0h len %0d crosses 4 KiB", addr, aw.len));
      if (aw.cache != 4'b0011) fail($sformatf("AWCACHE %b at 0x%0h", aw.cache, addr));
      if (aw.prot != 0 || aw.qos != 0 || aw.lock != 0) fail($sformatf("AWPROT/AWQOS/AWLOCK not zero at 0x%0h", addr));
      if (write_ids[aw.id]) fail($sformatf("AWID %0d reused while its write is outstanding", aw.id));
      if (writes_outstanding >= max_writes) fail($sformatf("more than %0d writes outstanding", max_writes));
    endfunction

    // a W beat joins the oldest burst still short of data
    function void take_w(axi_w_t w);
      int k = -1;
      foreach (aw_order[i]) if (aw_order[i].got < aw_order[i].beats) begin
        k = i;
        break;
      end
      if (k < 0) begin
        early_w.push_back(w);
        return;
      end
      put_beat(k, w);
    endfunction

    function void put_beat(int k, axi_w_t w);
      wr_txn_t txn = aw_order[k];
      longint unsigned beat_addr = txn.addr + 64 * txn.got;
      bit last_expected = txn.got == txn.beats - 1;
      if (w.last !== last_expected)
        fail($sformatf("WLAST %0d on beat %0d of %0d of the burst at 0x%0h", w.last, txn.got, txn.beats, txn.addr));
      for (int b = 0; b < 64; b++)
        if (w.strb[b]) begin
          if ($isunknown(w.data[8*b+:8])) fail($sformatf("unknown write data at 0x%0h", beat_addr + b));
          if (!store.write_allowed(beat_addr + b)) begin
            fail($sformatf("write strobe on 0x%0h, which no job may write", beat_addr + b));
            break;
          end
        end
      if ($isunknown(w.strb)) fail($sformatf("unknown WSTRB at 0x%0h", beat_addr));
      txn.data[txn.got] = w.data;
      txn.strb[txn.got] = w.strb;
      txn.got++;
      write_beats_total++;
      aw_order[k] = txn;
    endfunction

    function void emit(wr_txn_t txn, bit done);
      wr_event_t e;
      e.port = port;
      e.done = done;
      e.addr = txn.addr;
      e.beats = txn.beats;
      e.data = txn.data;
      e.strb = txn.strb;
      e.resp = txn.resp;
      e.cycle = cycle;
      events.push_back(e);
    endfunction

    // read and write channels of one port, called at every rising edge like tick
    function axi_rsp_t tick_axi(axi_req_t req, bit rst_n, bit ready_gate = 1);
      axi_rd_req_t rd;
      axi_rd_rsp_t rd_rsp;
      axi_rsp_t out;
      rd.ar = req.ar;
      rd.ar_valid = req.ar_valid;
      rd.r_ready = req.r_ready;
      tick_write(req, rst_n, ready_gate);
      rd_rsp = tick(rd, rst_n);
      out = wrsp;
      out.ar_ready = rd_rsp.ar_ready;
      out.r = rd_rsp.r;
      out.r_valid = rd_rsp.r_valid;
      return out;
    endfunction

    function void tick_write(axi_req_t req, bit rst_n, bit ready_gate);
      if (!rst_n) begin
        if ((req.aw_valid === 1'b1 || req.w_valid === 1'b1 || req.b_ready === 1'b1) && !wreset_reported && !power_up) begin
          fail("AWVALID, WVALID or BREADY high during reset");
          wreset_reported = 1;
        end
        return;
      end
      if (reset_cycles == 0) wreset_reported = 0;
      // tick() counts reset_cycles after this call, so the first working edge has reset_cycles 0 here
      if (reset_cycles < 2) begin
        if ((req.aw_valid === 1'b1 || req.w_valid === 1'b1 || req.b_ready === 1'b1) && !wreset_reported) begin
          fail("AWVALID, WVALID or BREADY high within two cycles of reset release");
          wreset_reported = 1;
        end
      end else if (reset_cycles >= 3 && req.b_ready !== 1'b1 && !wreset_reported) begin
        fail("BREADY low while the port works");
        wreset_reported = 1;
      end
      if ($isunknown(req.aw_valid) || $isunknown(req.w_valid) || $isunknown(req.b_ready))
        fail("AWVALID, WVALID or BREADY unknown");

      if (prev_aw_wait) begin
        if (req.aw_valid !== 1'b1) fail("AWVALID dropped before AWREADY");
        else if (req.aw !== prev_aw) fail("AW payload changed before AWREADY");
      end
      if (prev_w_wait) begin
        if (req.w_valid !== 1'b1) fail("WVALID dropped before WREADY");
        else if (req.w !== prev_w) fail("W payload changed before WREADY");
      end

      // write response
      if (wrsp.b_valid && req.b_ready) begin
        int k = -1;
        foreach (b_pending[i]) if (b_pending[i].id == int'(wrsp.b.id)) k = i;
        if (k >= 0) begin
          wr_txn_t txn = b_pending[k];
          if (txn.resp == AxiRespOkay) begin
            for (int beat = 0; beat < txn.beats; beat++)
              for (int b = 0; b < 64; b++)
                if (txn.strb[beat][b]) store.write_byte(txn.addr + 64 * beat + b, txn.data[beat][8*b+:8]);
            foreach (write_ranges[i])
              if (txn.addr >= write_ranges[i].lo && txn.addr < write_ranges[i].hi) write_ranges[i].beats += txn.beats;
          end else begin
            write_errors_sent++;
          end
          emit(txn, 1);
          b_pending.delete(k);
          write_ids[txn.id] = 0;
          writes_outstanding--;
        end
        wrsp.b_valid = 0;
      end

      // address, then data, so a W beat in the AW cycle finds its burst
      if (req.aw_valid && wrsp.aw_ready) begin
        wr_txn_t txn;
        check_aw(req.aw);
        txn.addr = longint'(req.aw.addr);
        txn.beats = int'(req.aw.len) + 1;
        txn.id = int'(req.aw.id);
        txn.got = 0;
        txn.aw_cycle = cycle;
        aw_order.push_back(txn);
        write_ids[txn.id] = 1;
        writes_outstanding++;
        writes_total++;
        store.check_write(port, txn.addr, 64 * txn.beats);
        emit(txn, 0);
        while (early_w.size() != 0 && aw_order[$].got < aw_order[$].beats) put_beat(aw_order.size() - 1, early_w.pop_front());
      end
      if (req.w_valid && wrsp.w_ready) take_w(req.w);
      prev_aw_wait = req.aw_valid && !wrsp.aw_ready;
      prev_aw = req.aw;
      prev_w_wait = req.w_valid && !wrsp.w_ready;
      prev_w = req.w;

      // complete bursts wait for their response latency
      while (aw_order.size() != 0 && aw_order[0].got == aw_order[0].beats) begin
        wr_txn_t txn = aw_order.pop_front();
        txn.resp = store.write_resp_of(txn.addr, 64 * txn.beats);
        txn.ready_at = now + write_latency + (write_jitter > 0 ? $urandom % (write_jitter + 1) : 0);
        b_pending.push_back(txn);
      end

      // any ready response, so B returns out of order across IDs
      if (!wrsp.b_valid) begin
        int ready[$];
        foreach (b_pending[i]) if (b_pending[i].ready_at <= now) ready.push_back(i);
        if (ready.size() != 0) begin
          wr_txn_t txn = b_pending[ready[$urandom % ready.size()]];
          wrsp.b.id = 8'(txn.id);
          wrsp.b.resp = txn.resp;
          wrsp.b_valid = 1;
        end
      end
      wrsp.aw_ready = ready_gate && writes_outstanding < max_writes && chance(awready_pct) && !write_hold;
      wrsp.w_ready = ready_gate && chance(wready_pct) && !write_hold;
    endfunction

    function string describe();
      string text = $sformatf("mem%0d at %0d: RVALID %0d ID %0d", port, now, rsp.r_valid, rsp.r.id);
      foreach (per_id[i])
        if (per_id[i].size() != 0)
          text = {text, $sformatf(", ID %0d: %0d reads, 0x%0h beat %0d of %0d ready at %0d", i, per_id[i].size(),
                                  per_id[i][0].addr, per_id[i][0].next_beat, per_id[i][0].beats, per_id[i][0].ready_at)};
      return text;
    endfunction

    function void start_window();
      measuring = 1;
      beats_window = 0;
      cycles_window = 0;
    endfunction

    function real utilization();
      return cycles_window == 0 ? 0.0 : real'(beats_window) / real'(cycles_window);
    endfunction
  endclass

endpackage

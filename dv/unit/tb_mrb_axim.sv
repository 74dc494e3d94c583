module tb_mrb_axim;

  import mrb_pkg::*;

  localparam mrb_cfg_t Cfg = MrbDefaultCfg;
  localparam int unsigned DefaultRequests = 6000;
  localparam int unsigned WatchdogCycles = 5000;
  localparam int unsigned FillRecords = 64;
  localparam int unsigned AuxTags = 1024;

  typedef struct {
    logic        aux;
    mem_req_t    row;
    aux_req_t    extra;
    int unsigned beats;
    logic        quant;
    addr_t       scale_addr;
    int unsigned scale_byte;
    addr_t       burst_addr[$];
    int unsigned burst_len[$];
  } request_t;

  typedef struct {
    addr_t       addr;
    int unsigned beats;
    int unsigned sent;
    int unsigned ready_cycle;
    int unsigned request;
  } burst_t;

  logic        clk;
  logic        rst_n;
  axi_rd_req_t axi_req;
  axi_rd_rsp_t axi_rsp;
  logic        miss_valid;
  mem_req_t    miss;
  logic        miss_ready;
  logic        aux_req_valid;
  aux_req_t    aux_req;
  logic        aux_req_ready;
  logic        beat_valid;
  pipe_beat_t  beat;
  logic        beat_ready;
  logic        fill_valid;
  fill_beat_t  fill;
  logic        aux_beat_valid;
  aux_beat_t   aux_beat;
  logic        beat_event;

  mrb_axim #(
      .Cfg      (Cfg),
      .Write    (1'b0),
      .axi_req_t(axi_rd_req_t),
      .axi_rsp_t(axi_rd_rsp_t)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .axi_req       (axi_req),
      .axi_rsp       (axi_rsp),
      .miss_valid    (miss_valid),
      .miss          (miss),
      .miss_ready    (miss_ready),
      .aux_req_valid (aux_req_valid),
      .aux_req       (aux_req),
      .aux_req_ready (aux_req_ready),
      .beat_valid    (beat_valid),
      .beat          (beat),
      .beat_ready    (beat_ready),
      .fill_valid    (fill_valid),
      .fill          (fill),
      .aux_beat_valid(aux_beat_valid),
      .aux_beat      (aux_beat),
      .opt_read_valid(1'b0),
      .opt_read      ('0),
      .opt_read_ready(),
      .opt_beat_valid(),
      .opt_beat      (),
      .wr_run_valid  ('0),
      .wr_run        ('0),
      .wr_run_ready  (),
      .wr_beat_valid ('0),
      .wr_beat       ('0),
      .wr_beat_ready (),
      .wr_done_valid (),
      .wr_done       (),
      .beat_event    (beat_event)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // model state
  request_t    requests         [int unsigned];
  int unsigned issue_order      [$];
  int unsigned deliver_next     [int unsigned];
  int unsigned fill_next        [int unsigned];
  int unsigned aux_next         [int unsigned];
  int unsigned by_seq           [int unsigned];
  int unsigned by_fill          [int unsigned];
  int unsigned by_tag           [int unsigned];
  int unsigned id_owner         [int unsigned];
  int unsigned id_bursts_left   [int unsigned];
  burst_t      pending          [int unsigned] [$];
  int unsigned ar_plan_next;

  int unsigned seed;
  int unsigned total_requests;
  int unsigned next_request;
  int unsigned cycle;
  int unsigned last_progress;
  int unsigned errors;
  int unsigned done_count;
  int unsigned beats_seen;
  int unsigned events_seen;
  int unsigned error_rows;
  int unsigned page_splits;
  int unsigned ready_percent;
  int unsigned ar_ready_percent;
  logic        error_injection;
  logic        issuing;

  // memory contents and errors, fixed by address
  function automatic logic [31:0] mix(input logic [63:0] value);
    logic [63:0] x;
    x = value * 64'h9e37_79b9_7f4a_7c15;
    x = x ^ (x >> 29);
    x = x * 64'hbf58_476d_1ce4_e5b9;
    return x[63:32] ^ x[31:0];
  endfunction

  function automatic data_t memory_beat(input addr_t addr);
    data_t data;
    for (int i = 0; i < DataBytes / 4; i++) data[32*i+:32] = mix({addr, 16'(i)});
    return data;
  endfunction

  function automatic logic [1:0] memory_resp(input addr_t addr);
    logic [31:0] h;
    if (!error_injection) return AxiRespOkay;
    h = mix({addr, 16'hbeef});
    if (h % 61 == 0) return AxiRespSlvErr;
    if (h % 67 == 0) return AxiRespDecErr;
    return AxiRespOkay;
  endfunction

  function automatic logic beat_bad(input addr_t addr);
    return memory_resp(addr) [1];
  endfunction

  // bursts as the read rules require them: scale beat first, then data cut at 4 beats and pages
  function automatic void plan_bursts(inout request_t req, input addr_t base);
    addr_t address;
    int unsigned left;
    int unsigned length;
    int unsigned to_page;
    req.burst_addr.delete();
    req.burst_len.delete();
    if (req.quant) begin
      req.burst_addr.push_back(req.scale_addr);
      req.burst_len.push_back(1);
    end
    address = base;
    left = req.beats;
    while (left > 0) begin
      to_page = (4096 - int'(address[11:0])) / 64;
      length  = left < Cfg.max_burst_beats ? left : Cfg.max_burst_beats;
      if (length > to_page) begin
        length = to_page;
        page_splits++;
      end
      req.burst_addr.push_back(address);
      req.burst_len.push_back(length);
      address += addr_t'(64 * length);
      left -= length;
    end
  endfunction

  function automatic addr_t random_base();
    addr_t base;
    base = {16'($urandom), $urandom} & ~addr_t'(63);
    if ($urandom_range(2) == 0) base[11:0] = 12'(4096 - 64 * $urandom_range(8, 1));
    return base;
  endfunction

  function automatic int unsigned free_key(input int unsigned range,
                                           input int unsigned used[int unsigned]);
    int unsigned key;
    for (int tries = 0; tries < 8; tries++) begin
      key = $urandom_range(range - 1);
      if (!used.exists(key)) return key;
    end
    return range;
  endfunction

  task automatic make_request(output request_t req, output logic ok);
    int unsigned data_bytes;
    int unsigned dim;
    int unsigned key;
    row_fmt_e fmt;
    ok = 1'b1;
    req.aux = $urandom_range(4) == 0;
    req.row = '0;
    req.extra = '0;
    if (req.aux) begin
      key = free_key(AuxTags, by_tag);
      if (key == AuxTags) begin
        ok = 1'b0;
        return;
      end
      req.extra.addr = random_base();
      req.extra.beats = 3'($urandom_range(4, 1));
      req.extra.tag = 10'(key);
      req.beats = req.extra.beats;
      req.quant = 1'b0;
      plan_bursts(req, req.extra.addr);
      return;
    end
    fmt = row_fmt_e'($urandom_range(4));
    dim = 8 * $urandom_range(64, 1);
    case (fmt)
      FmtFp32: data_bytes = 4 * dim;
      FmtBf16, FmtFp16: data_bytes = 2 * dim;
      FmtInt8: data_bytes = dim;
      default: data_bytes = dim / 2;
    endcase
    req.beats = (data_bytes + 63) / 64;
    req.quant = fmt == FmtInt8 || fmt == FmtInt4;
    req.row.addr = random_base();
    req.row.fmt = fmt;
    req.row.dim = dim_t'(dim);
    req.row.beats = beat_count_t'(req.beats);
    req.scale_addr = req.row.addr + addr_t'(data_bytes / 64 * 64);
    req.scale_byte = data_bytes % 64;
    case ($urandom_range(
        4
    ))
      0: req.row.fill = 1'b1;
      1: begin
        req.row.fill = 1'b1;
        req.row.deliver = 1'b1;
      end
      default: req.row.deliver = 1'b1;
    endcase
    if (req.row.fill) begin
      key = free_key(FillRecords, by_fill);
      if (key == FillRecords) begin
        req.row.fill = 1'b0;
        req.row.deliver = 1'b1;
      end else begin
        req.row.fill_idx = fill_idx_t'(key);
      end
    end
    req.row.slot = slot_t'($urandom);
    req.row.seq = seq_t'(next_request);
    req.row.weight = $urandom;
    req.row.epoch = 1'($urandom);
    req.row.reserved = 1'($urandom);
    plan_bursts(req, req.row.addr);
  endtask

  function automatic logic sticky_error(input request_t req, input int signed upto);
    logic  bad;
    addr_t base;
    base = req.aux ? req.extra.addr : req.row.addr;
    bad  = req.quant && beat_bad(req.scale_addr);
    for (int i = 0; i <= upto; i++) bad |= beat_bad(base + addr_t'(64 * i));
    return bad;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors < 20) $display("cycle %0d: %s", cycle, message);
  endtask

  task automatic finish_request(input int unsigned index);
    request_t req;
    req = requests[index];
    if (req.aux) begin
      if (aux_next[index] != req.beats) return;
      by_tag.delete(req.extra.tag);
    end else begin
      if (req.row.deliver && deliver_next[index] != req.beats) return;
      if (req.row.fill && fill_next[index] != req.beats + (req.quant ? 1 : 0)) return;
      if (req.row.deliver) by_seq.delete(req.row.seq);
      if (req.row.fill) by_fill.delete(req.row.fill_idx);
      if (sticky_error(req, req.beats - 1)) error_rows++;
    end
    requests.delete(index);
    done_count++;
  endtask

  // outputs of the unit, checked against the request they belong to
  task automatic check_beat();
    int unsigned index;
    request_t req;
    int unsigned position;
    data_t scale_beat;
    if (!by_seq.exists(beat.seq)) begin
      fail($sformatf("beat for unknown seq %0d", beat.seq));
      return;
    end
    index = by_seq[beat.seq];
    req = requests[index];
    position = deliver_next[index];
    scale_beat = memory_beat(req.scale_addr);
    if (beat.beat != beat_idx_t'(position))
      fail($sformatf("seq %0d beat %0d, expected %0d", beat.seq, beat.beat, position));
    if (beat.data !== memory_beat(req.row.addr + addr_t'(64 * position)))
      fail($sformatf("seq %0d beat %0d data", beat.seq, position));
    if (beat.last != (position == req.beats - 1))
      fail($sformatf("seq %0d beat %0d last", beat.seq, position));
    if (beat.error != sticky_error(req, position))
      fail($sformatf("seq %0d beat %0d error", beat.seq, position));
    if (beat.slot != req.row.slot || beat.weight != req.row.weight || beat.epoch != req.row.epoch ||
        beat.reserved != req.row.reserved || beat.cached)
      fail($sformatf("seq %0d sideband", beat.seq));
    if (req.quant && {beat.bias, beat.scale} !== scale_beat[8*req.scale_byte+:32])
      fail($sformatf("seq %0d scale %h bias %h", beat.seq, beat.scale, beat.bias));
    if (!req.quant && {beat.bias, beat.scale} !== '0)
      fail($sformatf("seq %0d scale on a float row", beat.seq));
    deliver_next[index] = position + 1;
    finish_request(index);
  endtask

  task automatic check_fill();
    int unsigned index;
    request_t req;
    int unsigned position;
    int unsigned data_beat;
    addr_t address;
    if (!by_fill.exists(fill.fill_idx)) begin
      fail($sformatf("fill for unknown record %0d", fill.fill_idx));
      return;
    end
    index = by_fill[fill.fill_idx];
    req = requests[index];
    position = fill_next[index];
    if (req.quant && position == 0) begin
      address = req.scale_addr;
      if (fill.beat != beat_idx_t'((req.scale_addr - req.row.addr) / 64) || fill.last)
        fail($sformatf("fill %0d scale beat index %0d", fill.fill_idx, fill.beat));
      if (fill.error != (req.quant && beat_bad(req.scale_addr))) fail("fill scale error");
    end else begin
      data_beat = req.quant ? position - 1 : position;
      address   = req.row.addr + addr_t'(64 * data_beat);
      if (fill.beat != beat_idx_t'(data_beat))
        fail($sformatf("fill %0d beat %0d, expected %0d", fill.fill_idx, fill.beat, data_beat));
      if (fill.last != (data_beat == req.beats - 1)) fail("fill last");
      if (fill.error != sticky_error(req, data_beat)) fail("fill error");
    end
    if (fill.data !== memory_beat(address)) fail($sformatf("fill %0d data", fill.fill_idx));
    fill_next[index] = position + 1;
    finish_request(index);
  endtask

  task automatic check_aux();
    int unsigned index;
    request_t req;
    int unsigned position;
    if (!by_tag.exists(aux_beat.tag)) begin
      fail($sformatf("aux beat for unknown tag %0d", aux_beat.tag));
      return;
    end
    index = by_tag[aux_beat.tag];
    req = requests[index];
    position = aux_next[index];
    if (aux_beat.beat != 2'(position) || aux_beat.last != (position == req.beats - 1))
      fail($sformatf("aux tag %0d beat %0d", aux_beat.tag, aux_beat.beat));
    if (aux_beat.data !== memory_beat(req.extra.addr + addr_t'(64 * position))) fail("aux data");
    if (aux_beat.error != sticky_error(req, position)) fail("aux error");
    aux_next[index] = position + 1;
    finish_request(index);
  endtask

  // AR side of the memory: every burst checked against the plan of its request
  task automatic take_ar();
    int unsigned index;
    request_t req;
    burst_t item;
    axi_ax_t ar;
    ar = axi_req.ar;
    if (ar.size != 3'd6 || ar.burst != AxiBurstIncr || ar.cache != 4'b0011 || ar.prot != '0 || ar.qos != '0 || ar.lock)
      fail("AR attributes");
    if (32'(ar.len) >= Cfg.max_burst_beats) fail($sformatf("AR length %0d", ar.len + 1));
    if (32'(ar.addr[11:0]) + 64 * (32'(ar.len) + 1) > 4096) fail("AR crosses a 4 KiB page");
    if (id_bursts_left.exists(ar.id) && id_bursts_left[ar.id] > 0) begin
      index = id_owner[ar.id];
    end else begin
      if (issue_order.size() == 0) begin
        fail("AR with no request behind it");
        return;
      end
      index = issue_order.pop_front();
      if (id_owner.exists(ar.id)) fail($sformatf("ID %0d reused while live", ar.id));
      id_owner[ar.id] = index;
      id_bursts_left[ar.id] = requests[index].burst_addr.size();
    end
    req = requests[index];
    ar_plan_next = req.burst_addr.size() - id_bursts_left[ar.id];
    if (ar.addr != req.burst_addr[ar_plan_next] || 32'(ar.len) + 1 != req.burst_len[ar_plan_next])
      fail($sformatf(
           "AR %h len %0d, expected %h len %0d",
           ar.addr,
           ar.len + 1,
           req.burst_addr[ar_plan_next],
           req.burst_len[ar_plan_next]
           ));
    id_bursts_left[ar.id]--;
    item.addr = ar.addr;
    item.beats = 32'(ar.len) + 1;
    item.sent = 0;
    item.ready_cycle = cycle + $urandom_range(120, 4);
    item.request = index;
    pending[ar.id].push_back(item);
  endtask

  // R side: a random ready ID, one beat at a time, order kept within an ID
  task automatic pick_r();
    int unsigned candidates[$];
    int unsigned id;
    burst_t item;
    axi_rsp.r_valid = 1'b0;
    foreach (pending[key]) begin
      if (pending[key].size() != 0 && pending[key][0].ready_cycle <= cycle)
        candidates.push_back(key);
    end
    if (candidates.size() == 0 || $urandom_range(9) == 0) return;
    id = candidates[$urandom_range(candidates.size()-1)];
    item = pending[id][0];
    axi_rsp.r_valid = 1'b1;
    axi_rsp.r.id = axi_id_t'(id);
    axi_rsp.r.data = memory_beat(item.addr + addr_t'(64 * item.sent));
    axi_rsp.r.resp = memory_resp(item.addr + addr_t'(64 * item.sent));
    axi_rsp.r.last = item.sent == item.beats - 1;
  endtask

  task automatic r_accepted();
    int unsigned id;
    id = axi_rsp.r.id;
    pending[id][0].sent++;
    if (pending[id][0].sent == pending[id][0].beats) begin
      void'(pending[id].pop_front());
      if (pending[id].size() == 0 && id_bursts_left[id] == 0) id_owner.delete(id);
    end
  endtask

  task automatic reset_model();
    requests.delete();
    issue_order.delete();
    deliver_next.delete();
    fill_next.delete();
    aux_next.delete();
    by_seq.delete();
    by_fill.delete();
    by_tag.delete();
    id_owner.delete();
    id_bursts_left.delete();
    pending.delete();
  endtask

  task automatic offer_request();
    request_t req;
    logic ok;
    if (next_request >= total_requests || !issuing) return;
    make_request(req, ok);
    if (!ok) return;
    if (req.aux) begin
      aux_req_valid = 1'b1;
      aux_req = req.extra;
      by_tag[req.extra.tag] = next_request;
    end else begin
      miss_valid = 1'b1;
      miss = req.row;
      if (req.row.deliver) by_seq[req.row.seq] = next_request;
      if (req.row.fill) by_fill[req.row.fill_idx] = next_request;
    end
    requests[next_request] = req;
    deliver_next[next_request] = 0;
    fill_next[next_request] = 0;
    aux_next[next_request] = 0;
  endtask

  // the clock edge: sample every handshake, then drive the next cycle
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (axi_req.ar_valid && axi_rsp.ar_ready) take_ar();
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        r_accepted();
        axi_rsp.r_valid <= 1'b0;
      end
      if (beat_valid && beat_ready) begin
        beats_seen++;
        check_beat();
        last_progress = cycle;
      end
      if (fill_valid) begin
        check_fill();
        last_progress = cycle;
      end
      if (aux_beat_valid) begin
        check_aux();
        last_progress = cycle;
      end
      if (beat_event) events_seen++;
      if (miss_valid && miss_ready || aux_req_valid && aux_req_ready) begin
        issue_order.push_back(next_request);
        next_request++;
        miss_valid <= 1'b0;
        aux_req_valid <= 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (!miss_valid && !aux_req_valid && $urandom_range(3) != 0) offer_request();
      if (!axi_rsp.r_valid) pick_r();
      axi_rsp.ar_ready = $urandom_range(99) < ar_ready_percent;
      if ($urandom_range(499) == 0) ready_percent = $urandom_range(100, 5);
      beat_ready = $urandom_range(99) < ready_percent;
      if (cycle - last_progress > WatchdogCycles && requests.size() != 0)
        $fatal(1, "FAIL tb_mrb_axim: no progress with %0d requests open", requests.size());
    end
  end

  task automatic run_until(input int unsigned target);
    while (next_request < target) @(negedge clk);
  endtask

  task automatic run_drain();
    while (requests.size() != 0) @(negedge clk);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    miss_valid = 1'b0;
    aux_req_valid = 1'b0;
    axi_rsp = '0;
    beat_ready = 1'b0;
    reset_model();
    repeat (3) @(negedge clk);
    last_progress = cycle;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("requests=%d", total_requests)) total_requests = DefaultRequests;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    done_count = 0;
    beats_seen = 0;
    events_seen = 0;
    error_rows = 0;
    page_splits = 0;
    next_request = 0;
    ready_percent = 80;
    ar_ready_percent = 80;
    error_injection = 1'b1;
    issuing = 1'b1;
    miss = '0;
    aux_req = '0;
    apply_reset();

    // first request offered in the first cycle out of reset
    offer_request();
    rst_n = 1'b1;

    run_until(total_requests / 2);
    apply_reset();
    offer_request();
    rst_n = 1'b1;
    run_until(total_requests);
    run_drain();

    repeat (200) @(negedge clk);
    if (32'(u_dut.u_issue.u_recycle.count) != 32'(u_dut.u_issue.fresh_q))
      $fatal(1, "FAIL tb_mrb_axim: IDs lost");
    if (errors != 0) $fatal(1, "FAIL tb_mrb_axim: %0d mismatches", errors);
    if (error_rows == 0 || page_splits == 0)
      $fatal(1, "FAIL tb_mrb_axim: errors or page splits not covered");
    $display("%0d requests completed, %0d pipe beats, %0d rows in error, %0d page splits",
             done_count, beats_seen, error_rows, page_splits);
    $display("PASS tb_mrb_axim");
    $finish;
  end

endmodule

module tb_mrb_axim_write;

  import mrb_pkg::*;

  localparam mrb_cfg_t Cfg = MrbTrainCfg;
  localparam int unsigned DefaultRuns = 400;
  localparam int unsigned DefaultReads = 300;
  localparam int unsigned WatchdogCycles = 5000;
  localparam int unsigned RegionBytes = 8192;
  localparam addr_t WriteBase = 48'h10_0000_0000;
  localparam addr_t ReadBase = 48'h20_0000_0000;

  typedef struct {
    int unsigned client;
    addr_t       addr;
    int unsigned beats;
    write_tag_t  tag;
    data_t       data[$];
    strb_t       strb[$];
    addr_t       burst_addr[$];
    int unsigned burst_len[$];
    int unsigned aw_seen;
    int unsigned b_seen;
    logic        error;
    logic        done;
  } run_rec_t;

  typedef struct {
    axi_id_t     id;
    addr_t       addr;
    int unsigned beats;
    int unsigned written;
    int unsigned run;
    logic [1:0]  resp;
    int unsigned ready_cycle;
  } wburst_t;

  typedef struct {
    addr_t       addr;
    int unsigned beats;
    int unsigned sent;
    int unsigned ready_cycle;
  } rburst_t;

  typedef struct {
    opt_read_t   read;
    int unsigned received;
    logic        error;
  } oread_t;

  logic                                          clk;
  logic                                          rst_n;
  axi_req_t                                      axi_req;
  axi_rsp_t                                      axi_rsp;
  logic                                          opt_read_valid;
  opt_read_t                                     opt_read;
  logic                                          opt_read_ready;
  logic                                          opt_beat_valid;
  opt_beat_t                                     opt_beat;
  logic        [NumWriteClients-1:0]             wr_run_valid;
  write_run_t  [NumWriteClients-1:0]             wr_run;
  logic        [NumWriteClients-1:0]             wr_run_ready;
  logic        [NumWriteClients-1:0]             wr_beat_valid;
  write_beat_t [NumWriteClients-1:0]             wr_beat;
  logic        [NumWriteClients-1:0]             wr_beat_ready;
  logic        [NumWriteClients-1:0]             wr_done_valid;
  write_done_t [NumWriteClients-1:0]             wr_done;

  mrb_axim #(
      .Cfg      (Cfg),
      .Write    (1'b1),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .axi_req       (axi_req),
      .axi_rsp       (axi_rsp),
      .miss_valid    (1'b0),
      .miss          ('0),
      .miss_ready    (),
      .aux_req_valid (1'b0),
      .aux_req       ('0),
      .aux_req_ready (),
      .beat_valid    (),
      .beat          (),
      .beat_ready    (1'b1),
      .fill_valid    (),
      .fill          (),
      .aux_beat_valid(),
      .aux_beat      (),
      .opt_read_valid(opt_read_valid),
      .opt_read      (opt_read),
      .opt_read_ready(opt_read_ready),
      .opt_beat_valid(opt_beat_valid),
      .opt_beat      (opt_beat),
      .wr_run_valid  (wr_run_valid),
      .wr_run        (wr_run),
      .wr_run_ready  (wr_run_ready),
      .wr_beat_valid (wr_beat_valid),
      .wr_beat       (wr_beat),
      .wr_beat_ready (wr_beat_ready),
      .wr_done_valid (wr_done_valid),
      .wr_done       (wr_done),
      .beat_event    ()
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // model state
  run_rec_t    runs          [$];
  int unsigned owner         [addr_t];
  int unsigned client_queue  [NumWriteClients] [$];
  int          client_run    [NumWriteClients];
  int unsigned client_beat   [NumWriteClients];
  logic        client_in_run [NumWriteClients];
  data_t       memory        [addr_t];
  strb_t       written       [addr_t];
  wburst_t     aw_order      [$];
  wburst_t     b_pending     [$];
  logic        w_queue_last  [$];
  data_t       w_queue_data  [$];
  strb_t       w_queue_strb  [$];
  logic        id_busy       [int unsigned];
  int          b_pick;
  rburst_t     r_pending     [int unsigned] [$];
  oread_t      reads         [int unsigned];
  int          r_pick;
  logic        in_burst;

  int unsigned seed;
  int unsigned total_runs;
  int unsigned total_reads;
  int unsigned reads_made;
  int unsigned reads_done;
  int unsigned runs_done;
  int unsigned runs_dropped;
  int unsigned cycle;
  int unsigned last_progress;
  int unsigned errors;
  int unsigned page_splits;
  int unsigned error_runs;
  int unsigned bursts_seen;
  int unsigned max_outstanding;
  int unsigned ready_percent;
  int unsigned release_cycles;
  logic        issuing;

  function automatic logic [31:0] mix(input logic [63:0] value);
    logic [63:0] x;
    x = value * 64'h9e37_79b9_7f4a_7c15;
    x = x ^ (x >> 29);
    x = x * 64'hbf58_476d_1ce4_e5b9;
    return x[63:32] ^ x[31:0];
  endfunction

  function automatic data_t read_beat(input addr_t addr);
    data_t data;
    for (int i = 0; i < DataBytes / 4; i++) data[32*i+:32] = mix({addr, 16'(i)});
    return data;
  endfunction

  function automatic logic read_bad(input addr_t addr);
    return mix({addr, 16'h0bad}) % 53 == 0;
  endfunction

  function automatic void fail(input string message);
    errors++;
    $display("FAIL tb_mrb_axim_write cycle %0d: %s", cycle, message);
    if (errors > 10) $fatal(1, "FAIL tb_mrb_axim_write: too many errors");
  endfunction

  // a run with its expected bursts: at most max_burst_beats, never across 4 KiB
  task automatic make_run(input int unsigned client);
    run_rec_t run;
    int unsigned index;
    int unsigned offset;
    int unsigned left;
    addr_t address;
    index = runs.size();
    run.client = client;
    run.beats = $urandom_range(3) == 0 ? $urandom_range(MaxRowBeats, 1) : $urandom_range(8, 1);
    offset = $urandom_range(1) ? 64 - $urandom_range(run.beats, 1) : $urandom_range(63);
    run.addr = WriteBase + addr_t'(index) * RegionBytes + addr_t'(offset) * DataBytes;
    run.tag = write_tag_t'(index);
    for (int i = 0; i < run.beats; i++) begin
      data_t data;
      strb_t strb;
      for (int word = 0; word < DataBytes / 4; word++) data[32*word+:32] = $urandom;
      case ($urandom_range(3))
        0: strb = {$urandom, $urandom};
        1: strb = strb_t'((65'd1 << $urandom_range(DataBytes, 1)) - 65'd1);
        default: strb = '1;
      endcase
      run.data.push_back(data);
      run.strb.push_back(strb);
      owner[run.addr+addr_t'(i)*DataBytes] = index;
    end
    left = run.beats;
    address = run.addr;
    while (left != 0) begin
      int unsigned length;
      int unsigned to_page;
      to_page = (4096 - int'(address[11:0])) / DataBytes;
      length = left;
      if (length > Cfg.max_burst_beats) length = Cfg.max_burst_beats;
      if (length > to_page) begin
        length = to_page;
        page_splits++;
      end
      run.burst_addr.push_back(address);
      run.burst_len.push_back(length);
      address += addr_t'(length) * DataBytes;
      left -= length;
    end
    run.aw_seen = 0;
    run.b_seen = 0;
    run.error = 1'b0;
    run.done = 1'b0;
    runs.push_back(run);
    client_queue[client].push_back(index);
  endtask

  // tags must be unique among a client's open runs
  function automatic int find_run(input int unsigned client, input write_tag_t tag);
    foreach (runs[i]) begin
      if (runs[i].client == client && runs[i].tag == tag && !runs[i].done &&
          runs[i].aw_seen != 0)
        return i;
    end
    return -1;
  endfunction

  task automatic take_aw();
    axi_ax_t aw;
    wburst_t burst;
    int unsigned index;
    aw = axi_req.aw;
    if (aw.size != 3'd6 || aw.burst != AxiBurstIncr || aw.cache != 4'b0011 || aw.lock ||
        aw.prot != '0 || aw.qos != '0)
      fail($sformatf("aw attributes %p", aw));
    if (!owner.exists(aw.addr)) begin
      fail($sformatf("aw to unknown address %h", aw.addr));
      return;
    end
    index = owner[aw.addr];
    if (runs[index].aw_seen >= runs[index].burst_addr.size() ||
        runs[index].burst_addr[runs[index].aw_seen] != aw.addr ||
        runs[index].burst_len[runs[index].aw_seen] != int'(aw.len) + 1) begin
      fail($sformatf("aw %h len %0d is not the next burst of run %0d", aw.addr, aw.len, index));
      return;
    end
    if (int'(aw.id) >= Cfg.write_ids || id_busy.exists(int'(aw.id)))
      fail($sformatf("aw id %0d out of range or in use", aw.id));
    id_busy[int'(aw.id)] = 1'b1;
    if (id_busy.size() > max_outstanding) max_outstanding = id_busy.size();
    runs[index].aw_seen++;
    burst.id = aw.id;
    burst.addr = aw.addr;
    burst.beats = int'(aw.len) + 1;
    burst.written = 0;
    burst.run = index;
    case ($urandom_range(23))
      0: burst.resp = AxiRespSlvErr;
      1: burst.resp = AxiRespDecErr;
      default: burst.resp = $urandom_range(7) == 0 ? AxiRespExOkay : AxiRespOkay;
    endcase
    burst.ready_cycle = 0;
    aw_order.push_back(burst);
    bursts_seen++;
  endtask

  // W beats may come before their AW; they are matched in AW order
  task automatic match_w();
    while (aw_order.size() != 0 && w_queue_data.size() != 0) begin
      addr_t address;
      logic last;
      data_t data;
      strb_t strb;
      address = aw_order[0].addr + addr_t'(aw_order[0].written) * DataBytes;
      last = w_queue_last.pop_front();
      data = w_queue_data.pop_front();
      strb = w_queue_strb.pop_front();
      aw_order[0].written++;
      if (last != (aw_order[0].written == aw_order[0].beats))
        fail($sformatf("wlast at beat %0d of %0d", aw_order[0].written, aw_order[0].beats));
      if (!memory.exists(address)) begin
        memory[address]  = '0;
        written[address] = '0;
      end
      for (int i = 0; i < DataBytes; i++) begin
        if (strb[i]) memory[address][8*i+:8] = data[8*i+:8];
      end
      written[address] = written[address] | strb;
      if (aw_order[0].written == aw_order[0].beats) begin
        wburst_t burst;
        burst = aw_order.pop_front();
        burst.ready_cycle = cycle + $urandom_range(40, 2);
        b_pending.push_back(burst);
      end
    end
  endtask

  task automatic take_b();
    wburst_t burst;
    int unsigned index;
    burst = b_pending[b_pick];
    b_pending.delete(b_pick);
    b_pick = -1;
    id_busy.delete(int'(burst.id));
    index = burst.run;
    runs[index].b_seen++;
    if (burst.resp[1]) runs[index].error = 1'b1;
  endtask

  task automatic check_done(input int unsigned client);
    int index;
    index = find_run(client, wr_done[client].tag);
    if (index < 0) begin
      fail($sformatf("client %0d done with unknown tag %0d", client, wr_done[client].tag));
      return;
    end
    if (runs[index].aw_seen != runs[index].burst_addr.size() ||
        runs[index].b_seen != runs[index].burst_addr.size())
      fail($sformatf("run %0d done after %0d of %0d responses", index, runs[index].b_seen,
                     runs[index].burst_addr.size()));
    if (wr_done[client].error != runs[index].error)
      fail($sformatf("run %0d error %0b, expected %0b", index, wr_done[client].error,
                     runs[index].error));
    for (int i = 0; i < runs[index].beats; i++) begin
      addr_t address;
      address = runs[index].addr + addr_t'(i) * DataBytes;
      if (!written.exists(address) || written[address] != runs[index].strb[i]) begin
        fail($sformatf("run %0d beat %0d strobes", index, i));
      end else begin
        for (int b = 0; b < DataBytes; b++) begin
          if (runs[index].strb[i][b] && memory[address][8*b+:8] != runs[index].data[i][8*b+:8])
            fail($sformatf("run %0d beat %0d byte %0d", index, i, b));
        end
      end
    end
    if (runs[index].error) error_runs++;
    runs[index].done = 1'b1;
    runs_done++;
  endtask

  // optimizer reads
  task automatic take_ar();
    axi_ax_t ar;
    rburst_t burst;
    ar = axi_req.ar;
    if (ar.size != 3'd6 || ar.burst != AxiBurstIncr || ar.addr[5:0] != '0)
      fail($sformatf("ar attributes %p", ar));
    if (32'(ar.addr[11:0]) + 64 * (32'(ar.len) + 1) > 4096) fail("ar crosses 4 KiB");
    burst.addr = ar.addr;
    burst.beats = int'(ar.len) + 1;
    burst.sent = 0;
    burst.ready_cycle = cycle + $urandom_range(60, 4);
    r_pending[int'(ar.id)].push_back(burst);
  endtask

  task automatic pick_r();
    int unsigned ready_ids[$];
    int unsigned id;
    addr_t address;
    foreach (r_pending[key]) begin
      if (r_pending[key].size() != 0 && r_pending[key][0].ready_cycle <= cycle)
        ready_ids.push_back(key);
    end
    if (ready_ids.size() == 0 || $urandom_range(4) == 0) return;
    id = ready_ids[$urandom_range(ready_ids.size() - 1)];
    address = r_pending[id][0].addr + addr_t'(r_pending[id][0].sent) * DataBytes;
    axi_rsp.r_valid = 1'b1;
    axi_rsp.r.id = axi_id_t'(id);
    axi_rsp.r.data = read_beat(address);
    axi_rsp.r.resp = read_bad(address) ? AxiRespSlvErr : AxiRespOkay;
    axi_rsp.r.last = r_pending[id][0].sent + 1 == r_pending[id][0].beats;
    r_pick = int'(id);
  endtask

  task automatic r_accepted();
    int unsigned id;
    id = int'(axi_rsp.r.id);
    r_pending[id][0].sent++;
    if (r_pending[id][0].sent == r_pending[id][0].beats) void'(r_pending[id].pop_front());
    if (r_pending[id].size() == 0) r_pending.delete(id);
    r_pick = -1;
  endtask

  task automatic check_opt_beat();
    int unsigned tag;
    addr_t address;
    logic bad;
    tag = int'(opt_beat.tag);
    if (!reads.exists(tag)) begin
      fail($sformatf("optimizer beat for unknown tag %0d", tag));
      return;
    end
    address = reads[tag].read.addr + addr_t'(reads[tag].received) * DataBytes;
    bad = reads[tag].error || read_bad(address);
    if (int'(opt_beat.beat) != reads[tag].received) fail($sformatf("tag %0d beat index", tag));
    if (opt_beat.data != read_beat(address)) fail($sformatf("tag %0d beat data", tag));
    if (opt_beat.error != bad) fail($sformatf("tag %0d beat error", tag));
    if (opt_beat.last != (reads[tag].received + 1 == int'(reads[tag].read.beats)))
      fail($sformatf("tag %0d beat last", tag));
    reads[tag].error = bad;
    reads[tag].received++;
    if (opt_beat.last) begin
      reads.delete(tag);
      reads_done++;
    end
  endtask

  task automatic offer_read();
    opt_read_t read;
    int unsigned tag;
    if (!issuing || reads_made >= total_reads || reads.size() >= 200) return;
    do tag = $urandom_range(255); while (reads.exists(tag));
    read.tag = opt_tag_t'(tag);
    read.beats = beat_count_t'($urandom_range(MaxRowBeats, 1));
    read.addr = ReadBase + addr_t'($urandom_range(4095)) * DataBytes;
    reads[tag].read = read;
    reads[tag].received = 0;
    reads[tag].error = 1'b0;
    opt_read_valid = 1'b1;
    opt_read = read;
  endtask

  // client drivers: a run, then its beats with random gaps
  task automatic drive_client(input int unsigned client);
    if (client_run[client] < 0) begin
      if (!issuing || client_queue[client].size() == 0 || $urandom_range(3) == 0) return;
      client_run[client] = int'(client_queue[client].pop_front());
      client_beat[client] = 0;
      client_in_run[client] = 1'b0;
    end
    if (!client_in_run[client]) begin
      wr_run_valid[client] = 1'b1;
      wr_run[client].addr = runs[client_run[client]].addr;
      wr_run[client].beats = beat_count_t'(runs[client_run[client]].beats);
      wr_run[client].tag = runs[client_run[client]].tag;
    end else if (!wr_beat_valid[client] && $urandom_range(4) != 0) begin
      wr_beat_valid[client] = 1'b1;
      wr_beat[client].data = runs[client_run[client]].data[client_beat[client]];
      wr_beat[client].strb = runs[client_run[client]].strb[client_beat[client]];
      wr_beat[client].last = client_beat[client] + 1 == runs[client_run[client]].beats;
    end
  endtask

  task automatic reset_model();
    foreach (runs[i]) begin
      if (!runs[i].done) begin
        runs[i].done = 1'b1;
        runs_dropped++;
      end
    end
    for (int c = 0; c < NumWriteClients; c++) begin
      client_queue[c].delete();
      client_run[c] = -1;
      client_in_run[c] = 1'b0;
    end
    aw_order.delete();
    b_pending.delete();
    w_queue_last.delete();
    w_queue_data.delete();
    w_queue_strb.delete();
    id_busy.delete();
    r_pending.delete();
    reads.delete();
    b_pick = -1;
    r_pick = -1;
    in_burst = 1'b0;
  endtask

  // the clock edge: sample every handshake
  always @(posedge clk) begin
    cycle++;
    if (!rst_n || release_cycles != 0) begin
      // the first edge is the one that clears the random initial state
      if (cycle > 1 && (axi_req.aw_valid || axi_req.w_valid || axi_req.b_ready ||
                        axi_req.ar_valid || axi_req.r_ready || wr_run_ready != '0 ||
                        wr_beat_ready != '0 || wr_done_valid != '0))
        fail("port active in reset or in its release cycle");
      if (rst_n) release_cycles--;
    end else begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) take_aw();
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        w_queue_last.push_back(axi_req.w.last);
        w_queue_data.push_back(axi_req.w.data);
        w_queue_strb.push_back(axi_req.w.strb);
        in_burst = !axi_req.w.last;
        last_progress = cycle;
      end else if (in_burst && !axi_req.w_valid) begin
        fail("wvalid dropped inside a burst");
      end
      match_w();
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        take_b();
        axi_rsp.b_valid <= 1'b0;
      end
      if (!axi_req.b_ready) fail("bready low while the port works");
      if (axi_req.ar_valid && axi_rsp.ar_ready) take_ar();
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        r_accepted();
        axi_rsp.r_valid <= 1'b0;
      end
      if (opt_read_valid && opt_read_ready) opt_read_valid <= 1'b0;
      if (opt_beat_valid) begin
        check_opt_beat();
        last_progress = cycle;
      end
      for (int c = 0; c < NumWriteClients; c++) begin
        if (wr_run_valid[c] && wr_run_ready[c]) begin
          wr_run_valid[c] <= 1'b0;
          client_in_run[c] = 1'b1;
        end
        if (wr_beat_valid[c] && wr_beat_ready[c]) begin
          wr_beat_valid[c] <= 1'b0;
          client_beat[c]++;
          if (client_beat[c] == runs[client_run[c]].beats) client_run[c] = -1;
        end
        if (wr_done_valid[c]) begin
          check_done(c);
          last_progress = cycle;
        end
      end
    end
  end

  // and drive the next cycle
  always @(negedge clk) begin
    if (rst_n && release_cycles == 0) begin
      for (int c = 0; c < NumWriteClients; c++) drive_client(c);
      if (!opt_read_valid && $urandom_range(2) == 0) offer_read();
      if (!axi_rsp.r_valid) pick_r();
      if (!axi_rsp.b_valid && b_pending.size() != 0 && $urandom_range(2) != 0) begin
        int unsigned choice;
        choice = $urandom_range(b_pending.size() - 1);
        if (b_pending[choice].ready_cycle <= cycle) begin
          b_pick = int'(choice);
          axi_rsp.b_valid = 1'b1;
          axi_rsp.b.id = b_pending[choice].id;
          axi_rsp.b.resp = b_pending[choice].resp;
        end
      end
      // the payload of an idle response channel is undefined, so it is driven at random
      if (!axi_rsp.b_valid) begin
        axi_rsp.b.id = axi_id_t'($urandom);
        axi_rsp.b.resp = 2'($urandom);
      end
      if ($urandom_range(299) == 0) ready_percent = $urandom_range(100, 10);
      axi_rsp.aw_ready = $urandom_range(99) < ready_percent;
      axi_rsp.w_ready = $urandom_range(99) < ready_percent;
      axi_rsp.ar_ready = $urandom_range(99) < ready_percent;
      if (cycle - last_progress > WatchdogCycles)
        $fatal(1, "FAIL tb_mrb_axim_write: no progress, %0d runs and %0d reads open",
               runs.size() - runs_done - runs_dropped, reads.size());
    end
  end

  task automatic apply_reset();
    rst_n = 1'b0;
    wr_run_valid = '0;
    wr_beat_valid = '0;
    opt_read_valid = 1'b0;
    axi_rsp = '0;
    reset_model();
    repeat (3) @(negedge clk);
    last_progress = cycle;
  endtask

  task automatic release_reset();
    release_cycles = 1;
    rst_n = 1'b1;
  endtask

  task automatic queue_runs(input int unsigned count);
    for (int i = 0; i < count; i++) make_run($urandom_range(NumWriteClients - 1));
  endtask

  function automatic logic all_done();
    foreach (runs[i]) if (!runs[i].done) return 1'b0;
    return reads.size() == 0 && reads_made >= total_reads;
  endfunction

  always @(posedge clk) begin
    if (opt_read_valid && opt_read_ready) reads_made++;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("runs=%d", total_runs)) total_runs = DefaultRuns;
    if (!$value$plusargs("reads=%d", total_reads)) total_reads = DefaultReads;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    runs_done = 0;
    runs_dropped = 0;
    reads_made = 0;
    reads_done = 0;
    page_splits = 0;
    error_runs = 0;
    bursts_seen = 0;
    max_outstanding = 0;
    ready_percent = 80;
    release_cycles = 0;
    issuing = 1'b1;
    wr_run = '0;
    wr_beat = '0;
    opt_read = '0;
    apply_reset();

    // traffic cut by a reset, then a full run to the end
    queue_runs(total_runs / 4);
    release_reset();
    repeat (600) @(negedge clk);
    apply_reset();
    release_reset();
    queue_runs(total_runs);
    while (!all_done()) @(negedge clk);
    repeat (20) @(negedge clk);
    if (wr_done_valid != '0 || opt_beat_valid) fail("completion after the end");

    if (runs_done < total_runs) fail($sformatf("only %0d runs done", runs_done));
    if (page_splits == 0 || error_runs == 0 || max_outstanding < 8)
      fail($sformatf("stimulus too weak: %0d splits, %0d error runs, %0d outstanding",
                     page_splits, error_runs, max_outstanding));
    $display("tb_mrb_axim_write: %0d runs, %0d bursts, %0d page splits, %0d error runs",
             runs_done, bursts_seen, page_splits, error_runs);
    $display("tb_mrb_axim_write: %0d dropped by reset, %0d optimizer reads, %0d IDs outstanding",
             runs_dropped, reads_done, max_outstanding);
    if (errors == 0) $display("PASS tb_mrb_axim_write seed=%0d", seed);
    else $display("FAIL tb_mrb_axim_write: %0d errors", errors);
    $finish;
  end

endmodule

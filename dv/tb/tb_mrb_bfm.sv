`timescale 1ns / 1ps

module tb_mrb_bfm;
  import mrb_pkg::*;
  import mrb_tb_pkg::*;
  import mrb_mem_pkg::*;
  import mrb_sink_pkg::*;

  import "DPI-C" function void mrb_tb_exit(int code);

  typedef struct {
    longint unsigned addr;
    int beats;
    int got;
    longint unsigned accepted;
  } master_txn_t;

  logic clk = 0;
  logic rst_n = 0;
  axi_rd_req_t req;
  axi_rd_rsp_t rsp;
  stream_req_t stream_req;
  logic tready;

  int unsigned seed = 1;
  mrb_mem_store store;
  mrb_axi_mem mem;
  mrb_stream_sink sink;
  master_txn_t outstanding[256][$];
  mrb_packet sent[$];
  mrb_packet sending;
  int sending_beat;
  longint unsigned region_base = 64'h0000_2000_0000;
  bit traffic;
  int issued;
  int completed;
  int dropped;
  int master_ready;
  int out_of_order;
  int error_beats;
  int min_latency = 1 << 30;
  int expected_errors;
  int packets_checked;

  always #1.25 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (mem != null) begin
      rsp <= mem.tick(req, rst_n);
      tready <= sink.tick(stream_req, rst_n);
    end
  end

  always @(negedge rst_n) begin
    req <= '0;
    stream_req <= '0;
    rsp <= '0;
    tready <= 0;
    foreach (outstanding[i]) begin
      dropped += outstanding[i].size();
      outstanding[i].delete();
    end
    sending = null;
  end

  // AXI read master, which like the block keeps its valid and ready low for two cycles after reset
  always @(posedge clk) begin : master
    axi_rd_req_t next;
    master_txn_t txn;
    longint unsigned addr;
    int id;
    int beats;
    if (!rst_n) master_ready <= 0;
    else master_ready <= master_ready + (master_ready < 3);
    if (rst_n && mem != null && master_ready >= 2) begin
      next = req;
      if (rsp.r_valid && req.r_ready) begin
        id = int'(rsp.r.id);
        if (outstanding[id].size() == 0) tb_error($sformatf("beat for ID %0d with nothing outstanding", id));
        else begin
          txn = outstanding[id][0];
          addr = txn.addr + 64 * txn.got;
          if (txn.got == 0 && int'(cycle - txn.accepted) < min_latency) min_latency = int'(cycle - txn.accepted);
          if (rsp.r.data != store.read_line(addr)) tb_error($sformatf("data mismatch at 0x%0h", addr));
          if (rsp.r.resp != store.resp_of(addr)) tb_error($sformatf("RRESP %0d at 0x%0h", rsp.r.resp, addr));
          if (rsp.r.resp != AxiRespOkay) error_beats++;
          if (rsp.r.last != (txn.got == txn.beats - 1)) tb_error($sformatf("RLAST wrong at 0x%0h", addr));
          txn.got++;
          if (txn.got == txn.beats) begin
            void'(outstanding[id].pop_front());
            completed++;
            for (int other = 0; other < 256; other++)
              if (other != id && outstanding[other].size() != 0 && outstanding[other][0].accepted < txn.accepted) begin
                out_of_order++;
                break;
              end
          end else outstanding[id][0] = txn;
        end
      end
      if (req.ar_valid && rsp.ar_ready) begin
        txn.addr = longint'(req.ar.addr);
        txn.beats = int'(req.ar.len) + 1;
        txn.got = 0;
        txn.accepted = cycle;
        outstanding[req.ar.id].push_back(txn);
        issued++;
        next.ar_valid = 0;
      end
      if (!next.ar_valid && traffic && chance(60)) begin
        beats = urand_range(1, 4);
        addr = region_base + 64 * longint'($urandom % 4096);
        if ((addr & 64'hfff) + 64 * beats > 4096) beats = int'((4096 - (addr & 64'hfff)) / 64);
        next.ar = '0;
        next.ar.id = 8'($urandom % 24);
        next.ar.addr = addr[AddrWidth-1:0];
        next.ar.len = 8'(beats - 1);
        next.ar.size = 3'd6;
        next.ar.burst = AxiBurstIncr;
        next.ar.cache = 4'b0011;
        next.ar_valid = 1;
      end
      next.r_ready = chance(70);
      req <= next;
    end else req <= '0;
  end

  // stream source
  always @(posedge clk) begin : source
    stream_req_t next;
    int beats;
    if (rst_n && mem != null && master_ready >= 2) begin
      next = stream_req;
      if (stream_req.tvalid && tready) begin
        sending_beat++;
        if (stream_req.tlast) sending = null;
        next.tvalid = 0;
      end
      if (sending == null && traffic && chance(30)) begin
        beats = urand_range(1, 4);
        sending = new();
        sending.tid = $urandom % 16;
        sending.user = 24'($urandom);
        for (int i = 0; i < beats; i++) begin
          sending.data.push_back({16{$urandom}});
          sending.keep.push_back(i == beats - 1 ? (64'd1 << urand_range(1, 63)) - 1 : '1);
        end
        sent.push_back(sending);
        sending_beat = 0;
      end
      if (sending != null && !next.tvalid && chance(70)) begin
        next.tvalid = 1;
        next.tdata = sending.data[sending_beat];
        next.tkeep = sending.keep[sending_beat];
        next.tlast = sending_beat == sending.data.size() - 1;
        next.tid = 4'(sending.tid);
        next.tuser = sending.user;
      end
      stream_req <= next;
    end else stream_req <= '0;
  end

  function automatic void check_packets();
    while (sink.received.size() != 0) begin
      mrb_packet got = sink.received.pop_front();
      mrb_packet want;
      if (sent.size() == 0) begin
        tb_error("sink delivered a packet that was never sent");
        return;
      end
      want = sent.pop_front();
      if (got.tid != want.tid || got.user != want.user || got.data != want.data || got.keep != want.keep)
        tb_error($sformatf("packet %0d differs from the one sent", packets_checked));
      packets_checked++;
    end
  endfunction

  always @(posedge clk) if (sink != null) check_packets();

  task automatic run_traffic(int cycles);
    traffic = 1;
    repeat (cycles) @(posedge clk);
    traffic = 0;
  endtask

  task automatic expect_protocol_error(string what, int errors_before);
    if (error_count == errors_before + 1) begin
      error_count = errors_before;
      if (errors_before == 0) first_error = "";
    end else tb_error($sformatf("%s not flagged", what));
  endtask

  initial begin
    int errors_before;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    req = '0;
    stream_req = '0;
    store = mrb_mem_store::get();
    void'(store.add_region(region_base, 4096, 64, 16, TbFmtFp32, 1, 64'h1234));
    store.add_error(region_base + 64 * 100, 64, AxiRespSlvErr);
    store.add_error(region_base + 64 * 2050, 64 * 3, AxiRespDecErr);
    mem = new(0);
    mem.latency = 60;
    mem.jitter = 40;
    sink = new();
    sink.mode = mrb_stream_sink::ReadyBursty;
    repeat (5) @(posedge clk);
    #0.6 rst_n = 1;
    repeat (3) @(posedge clk);

    run_traffic(20000);

    // reset with reads outstanding drops them in the model and the master alike
    #0.3 rst_n = 0;
    repeat (3) @(posedge clk);
    #0.6 rst_n = 1;
    repeat (3) @(posedge clk);
    sent.delete();
    run_traffic(10000);
    repeat (2000) @(posedge clk);

    if (issued < 1000 || completed + dropped != issued || mem.outstanding != 0)
      tb_error($sformatf("%0d reads issued, %0d completed, %0d dropped at reset, %0d left", issued, completed, dropped,
                         mem.outstanding));
    if (out_of_order == 0) tb_error("no read completed out of order");
    if (error_beats == 0) tb_error("no injected error response seen");
    if (min_latency < mem.latency) tb_error($sformatf("first beat after %0d cycles, latency %0d", min_latency, mem.latency));
    if (packets_checked < 100) tb_error($sformatf("only %0d packets checked", packets_checked));
    if (sent.size() != 0) tb_error($sformatf("%0d packets sent but not received", sent.size()));

    // the checks must flag a bad master
    muted = 1;
    errors_before = error_count;
    mem.check_ar('{id: 0, addr: 48'h1000, len: 8'd4, size: 3'd6, burst: AxiBurstIncr, cache: 4'b0011, default: '0});
    expect_protocol_error("five-beat burst", errors_before);
    errors_before = error_count;
    mem.check_ar('{id: 0, addr: 48'h1fc0, len: 8'd1, size: 3'd6, burst: AxiBurstIncr, cache: 4'b0011, default: '0});
    expect_protocol_error("4 KiB crossing", errors_before);
    errors_before = error_count;
    mem.check_ar('{id: 0, addr: 48'h1000, len: 8'd0, size: 3'd5, burst: AxiBurstIncr, cache: 4'b0011, default: '0});
    expect_protocol_error("32-byte beat", errors_before);
    muted = 0;

    $display("reads %0d, out of order %0d, error beats %0d, packets %0d", completed, out_of_order, error_beats,
             packets_checked);
    if (error_count == 0) $display("PASS tb_mrb_bfm seed=%0d", seed);
    else $display("FAIL tb_mrb_bfm seed=%0d: %s", seed, first_error);
    mrb_tb_exit(error_count == 0 ? 0 : 1);
  end

endmodule

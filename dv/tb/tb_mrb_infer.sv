`timescale 1ns / 1ps

module tb_mrb_infer;
  import mrb_pkg::*;
  import mrb_tb_pkg::*;
  import mrb_mem_pkg::*;
  import mrb_sink_pkg::*;
  import mrb_ref_pkg::*;

  import "DPI-C" function void mrb_tb_exit(int code);

  logic clk = 0;
  logic rst_n = 1;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq_done;
  logic irq_error;
  logic irq_event;
  axi_rd_req_t [NumPorts-1:0] mem_req;
  axi_rd_rsp_t [NumPorts-1:0] mem_rsp;
  stream_req_t stream_req;
  stream_rsp_t stream_rsp;

  string test_name = "smoke";
  int unsigned seed = 1;
  longint unsigned max_cycles = 2_000_000;
  longint unsigned stall_limit = 200_000;
  longint unsigned last_progress;
  bit running;

  mrb_mem_store store;
  mrb_axi_mem mem[NumPorts];
  mrb_stream_sink sink;
  mrb_ref_model model;
  mrb_scoreboard sb;
  longint unsigned table_heap = 64'h0040_0000_0000;
  int dump_fd;

  always #1.25 clk = ~clk;

  mrb_infer dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp),
      .irq_done  (irq_done),
      .irq_error (irq_error),
      .irq_event (irq_event),
      .mem_req   (mem_req),
      .mem_rsp   (mem_rsp),
      .stream_req(stream_req),
      .stream_rsp(stream_rsp)
  );

  mrb_host u_host (
      .clk      (clk),
      .rst_n    (rst_n),
      .apb_req  (apb_req),
      .apb_rsp  (apb_rsp),
      .irq_done (irq_done),
      .irq_error(irq_error),
      .irq_event(irq_event)
  );

  // devices around the block
  initial begin
    mem_rsp = '0;
    stream_rsp = '0;
  end

  always @(negedge rst_n) begin
    mem_rsp <= '0;
    stream_rsp <= '0;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle == 2) power_up = 0;
    if (running) begin
      for (int p = 0; p < NumPorts; p++) mem_rsp[p] <= mem[p].tick(mem_req[p], rst_n);
      stream_rsp.tready <= sink.tick(stream_req, rst_n);
      if (stream_req.tvalid && stream_rsp.tready) last_progress = cycle;
      for (int p = 0; p < NumPorts; p++) if (mem_rsp[p].r_valid && mem_req[p].r_ready) last_progress = cycle;
      while (sink.received.size() != 0) sb.packet(sink.received.pop_front());
      if (rst_n && !$isunknown(rst_n) && cycle > 3) begin
        if ($isunknown({irq_done, irq_error, irq_event})) tb_error("interrupt output unknown");
      end
      if (u_host.last_apb_cycle > last_progress) last_progress = u_host.last_apb_cycle;
      if (sb.outstanding() != 0 && cycle - last_progress > stall_limit) begin
        for (int p = 0; p < NumPorts; p++) tb_note(mem[p].describe());
        tb_note($sformatf("RREADY %0d %0d ARVALID %0d %0d TVALID %0d TREADY %0d", mem_req[0].r_ready,
                          mem_req[1].r_ready, mem_req[0].ar_valid, mem_req[1].ar_valid, stream_req.tvalid,
                          stream_rsp.tready));
      end
      if (sb.outstanding() != 0 && cycle - last_progress > stall_limit)
        finish($sformatf("watchdog: no stream or register progress for %0d cycles, %0d jobs pending (read beats %0d and %0d, reads outstanding %0d and %0d)",
                         stall_limit, sb.outstanding(), mem[0].beats_total, mem[1].beats_total, mem[0].outstanding,
                         mem[1].outstanding));
      if (abort_run) finish();
      if (cycle > max_cycles) finish($sformatf("watchdog: test still running after %0d cycles", max_cycles));
    end
  end

  function automatic void finish(string reason = "");
    string verdict;
    if (reason != "") tb_error(reason);
    if (error_count == 0) $display("PASS %s seed=%0d", test_name, seed);
    else $display("FAIL %s seed=%0d: %s%s", test_name, seed, first_error,
                  error_count > 1 ? $sformatf(" (%0d errors)", error_count) : "");
    if (dump_fd != 0) $fclose(dump_fd);
    mrb_tb_exit(error_count == 0 ? 0 : 1);
  endfunction

  // tests as methods of a class, so the compiler gets one function per test instead of one huge coroutine
  class mrb_suite;
`include "mrb_tests.svh"
`include "mrb_tests_load.svh"
  endclass

  mrb_suite suite;


  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    verbose = $test$plusargs("VERBOSE");
    void'($urandom(seed));
    store = mrb_mem_store::get();
    for (int p = 0; p < NumPorts; p++) mem[p] = new(p);
    sink = new();
    model = new();
    sb = new(model);
    u_host.init(model, sb);
    suite = new();
    running = 1;
    suite.apply_reset();
    suite.run_test(test_name);
    finish();
  end

endmodule

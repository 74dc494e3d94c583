`timescale 1ns / 1ps

module tb_mrb_train;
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
  axi_req_t [NumPorts-1:0] mem_req;
  axi_rsp_t [NumPorts-1:0] mem_rsp;

  string test_name = "smoke";
  int unsigned seed = 1;
  longint unsigned max_cycles = 2_000_000;
  longint unsigned stall_limit = 200_000;
  longint unsigned last_progress;
  bit running;

  mrb_mem_store store;
  mrb_axi_mem mem[NumPorts];
  // the sink takes no stream here; its ready pattern paces AWREADY and WREADY
  mrb_stream_sink sink;
  mrb_ref_model model;
  mrb_mem_scoreboard sb;
  longint unsigned table_heap = 64'h0040_0000_0000;
  int dump_fd;

  always #1.25 clk = ~clk;

  mrb_train dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .apb_req  (apb_req),
      .apb_rsp  (apb_rsp),
      .irq_done (irq_done),
      .irq_error(irq_error),
      .irq_event(irq_event),
      .mem_req  (mem_req),
      .mem_rsp  (mem_rsp)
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

  initial mem_rsp = '0;

  always @(negedge rst_n) mem_rsp <= '0;

  always @(posedge clk) begin
    cycle++;
    if (cycle == 2) power_up = 0;
    if (running) begin
      for (int p = 0; p < NumPorts; p++) begin
        if ((mem_rsp[p].r_valid && mem_req[p].r_ready) || (mem_rsp[p].b_valid && mem_req[p].b_ready) ||
            (mem_rsp[p].w_ready && mem_req[p].w_valid))
          last_progress = cycle;
        mem_rsp[p] <= mem[p].tick_axi(mem_req[p], rst_n, sink.next_ready());
        while (mem[p].events.size() != 0) sb.write_event(mem[p].events.pop_front());
      end
      if (rst_n && !$isunknown(rst_n) && cycle > 3) begin
        if ($isunknown({irq_done, irq_error, irq_event})) tb_error("interrupt output unknown");
      end
      if (u_host.last_apb_cycle > last_progress) last_progress = u_host.last_apb_cycle;
      if (sb.outstanding() != 0 && cycle - last_progress > stall_limit) begin
        for (int p = 0; p < NumPorts; p++) tb_note(mem[p].describe());
        tb_note($sformatf("writes outstanding %0d %0d, AWVALID %0d %0d WVALID %0d %0d", mem[0].writes_outstanding,
                          mem[1].writes_outstanding, mem_req[0].aw_valid, mem_req[1].aw_valid, mem_req[0].w_valid,
                          mem_req[1].w_valid));
        finish($sformatf("watchdog: no memory or register progress for %0d cycles, %0d jobs pending (read beats %0d and %0d, writes %0d and %0d)",
                         stall_limit, sb.outstanding(), mem[0].beats_total, mem[1].beats_total, mem[0].writes_total,
                         mem[1].writes_total));
      end
      if (abort_run) finish();
      if (cycle > max_cycles) finish($sformatf("watchdog: test still running after %0d cycles", max_cycles));
    end
  end

  function automatic void finish(string reason = "");
    if (reason != "") tb_error(reason);
    if (error_count == 0) $display("PASS %s seed=%0d", test_name, seed);
    else $display("FAIL %s seed=%0d: %s%s", test_name, seed, first_error,
                  error_count > 1 ? $sformatf(" (%0d errors)", error_count) : "");
    if (dump_fd != 0) $fclose(dump_fd);
    mrb_tb_exit(error_count == 0 ? 0 : 1);
  endfunction

  class mrb_suite;
`include "mrb_tests.svh"
`include "mrb_tests_load.svh"
`include "mrb_tests_train.svh"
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
    u_host.init_train(sb);
    suite = new();
    running = 1;
    fork
      u_host.cpl_service();
    join_none
    suite.apply_reset();
    begin
      bit known;
      suite.run_train_test(test_name, known);
      if (!known) suite.run_test(test_name);
    end
    finish();
  end

endmodule

`timescale 1ns / 1ps

module tb_mrb_infer;
  import mrb_pkg::*;
  import mrb_tb_pkg::*;
  import mrb_mem_pkg::*;
  import mrb_sink_pkg::*;
  import mrb_ref_pkg::*;

  axi_rd_req_t [NumPorts-1:0] mem_req;
  axi_rd_rsp_t [NumPorts-1:0] mem_rsp;
  stream_req_t stream_req;
  stream_rsp_t stream_rsp;
  mrb_stream_sink sink;
  mrb_scoreboard sb;

`include "mrb_tb_top.svh"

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

  initial stream_rsp = '0;

  always @(negedge rst_n) stream_rsp <= '0;

  always @(posedge clk) begin
    cycle++;
    if (cycle == 2) power_up = 0;
    if (running) begin
      for (int p = 0; p < NumPorts; p++) mem_rsp[p] <= mem[p].tick(mem_req[p], rst_n);
      stream_rsp.tready <= sink.tick(stream_req, rst_n);
      if (stream_req.tvalid && stream_rsp.tready) last_progress = cycle;
      for (int p = 0; p < NumPorts; p++) if (mem_rsp[p].r_valid && mem_req[p].r_ready) last_progress = cycle;
      while (sink.received.size() != 0) sb.packet(sink.received.pop_front());
      check_cycle(sb.outstanding(), "stream",
                  $sformatf("RREADY %0d %0d ARVALID %0d %0d TVALID %0d TREADY %0d", mem_req[0].r_ready,
                            mem_req[1].r_ready, mem_req[0].ar_valid, mem_req[1].ar_valid, stream_req.tvalid,
                            stream_rsp.tready),
                  $sformatf("read beats %0d and %0d, reads outstanding %0d and %0d", mem[0].beats_total,
                            mem[1].beats_total, mem[0].outstanding, mem[1].outstanding));
    end
  end

`include "mrb_tb_cover.svh"

  cov_stream_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
      stream_req.tvalid && !stream_rsp.tready);

  // tests as methods of a class, so the compiler gets one function per test instead of one huge coroutine
  class mrb_suite;
`include "mrb_tests.svh"
`include "mrb_tests_load.svh"
`include "mrb_tests_numerics.svh"
`include "mrb_tests_regmap.svh"
`include "mrb_tests_ctrl.svh"
`include "mrb_tests_bad.svh"
`include "mrb_tests_lockslots.svh"
`include "mrb_tests_lockmix.svh"
`include "mrb_tests_lockend.svh"
  endclass

  mrb_suite suite;

  initial begin
    read_plusargs();
    sink = new();
    sb = new(model);
    u_host.init(model, sb);
    suite = new();
    running = 1;
    suite.apply_reset();
    suite.run_test(test_name);
    finish();
  end

endmodule

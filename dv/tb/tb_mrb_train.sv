`timescale 1ns / 1ps

module tb_mrb_train;
  import mrb_pkg::*;
  import mrb_tb_pkg::*;
  import mrb_mem_pkg::*;
  import mrb_sink_pkg::*;
  import mrb_ref_pkg::*;

  axi_req_t [NumPorts-1:0] mem_req;
  axi_rsp_t [NumPorts-1:0] mem_rsp;
  // the sink takes no stream here; its ready pattern paces AWREADY and WREADY
  mrb_stream_sink sink;
  mrb_mem_scoreboard sb;

`include "mrb_tb_top.svh"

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
      check_cycle(sb.outstanding(), "memory",
                  $sformatf("writes outstanding %0d %0d, AWVALID %0d %0d WVALID %0d %0d",
       mem[0].writes_outstanding, mem[1].writes_outstanding, mem_req[0].aw_valid,
       mem_req[1].aw_valid, mem_req[0].w_valid, mem_req[1].w_valid),
                  $sformatf("read beats %0d and %0d, writes %0d and %0d", mem[0].beats_total, mem[1].beats_total,
       mem[0].writes_total, mem[1].writes_total));
    end
  end

`include "mrb_tb_cover.svh"

  logic write_stalled;
  logic write_error;

  always_comb begin
    write_stalled = 1'b0;
    write_error = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (mem_req[p].aw_valid && !mem_rsp[p].aw_ready || mem_req[p].w_valid && !mem_rsp[p].w_ready)
        write_stalled = 1'b1;
      if (mem_rsp[p].b_valid && mem_req[p].b_ready && mem_rsp[p].b.resp[1]) write_error = 1'b1;
    end
  end

  cov_write_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) write_stalled);
  cov_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) write_error);
  cov_err_out_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_done_valid && job_done.error == ErrOutWrite);
  cov_err_optim_mem :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_done_valid && job_done.error == ErrOptimMem);
  cov_err_bad_desc :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_done_valid && job_done.error == ErrBadDesc);
  cov_grad_sgd :
  cover property (@(posedge clk) disable iff (!rst_n)
      bag_valid && bag.grad && bag.optimizer == OptSgd);
  cov_grad_adagrad :
  cover property (@(posedge clk) disable iff (!rst_n)
      bag_valid && bag.grad && bag.optimizer == OptAdagrad);
  // a gradient bag's fmt names its FP32 entries and out_fmt the table's row format
  cov_grad_fp32 :
  cover property (@(posedge clk) disable iff (!rst_n)
      bag_valid && bag.grad && bag.out_fmt == OutFp32);
  cov_grad_bf16 :
  cover property (@(posedge clk) disable iff (!rst_n)
      bag_valid && bag.grad && bag.out_fmt == OutBf16);
  cov_grad_fp16 :
  cover property (@(posedge clk) disable iff (!rst_n)
      bag_valid && bag.grad && bag.out_fmt == OutFp16);
  cov_grad_skipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      bag_valid && bag.grad && bag.grad_skip);
  cov_lock_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      dut.u_core.count_inc[CntLockHolds] != '0);

`define MRB_TB_TRAIN
  class mrb_suite;
`include "mrb_tests.svh"
`include "mrb_tests_load.svh"
`include "mrb_tests_numerics.svh"
`include "mrb_tests_train.svh"
`include "mrb_tests_gradlock.svh"
`include "mrb_tests_regmap.svh"
`include "mrb_tests_ctrl.svh"
`include "mrb_tests_bad.svh"
`include "mrb_tests_lockslots.svh"
`include "mrb_tests_lockmix.svh"
`include "mrb_tests_gradhot.svh"
`include "mrb_tests_gradkeep.svh"
`include "mrb_tests_lockend.svh"
  endclass

  mrb_suite suite;

  initial begin
    read_plusargs();
    sink = new();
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
      if (!known) suite.run_gradhot_test(test_name, known);
      if (!known) suite.run_gradkeep_test(test_name, known);
      if (!known) suite.run_test(test_name);
    end
    finish();
  end

endmodule

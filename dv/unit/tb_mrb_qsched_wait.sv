module tb_mrb_qsched_wait;

  tb_mrb_qsched #(.LevelWait(1'b1)) u_bench ();

endmodule

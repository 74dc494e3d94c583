module tb_mrb_rowlock_share;

  tb_mrb_rowlock #(.Shares(1'b1)) u_bench ();

endmodule

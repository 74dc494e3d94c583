module mrb_dequant
  import mrb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input deq_in_t in,
    output logic in_ready,
    output logic out_valid,
    output deq_out_t out,
    input logic out_ready
);

  assign in_ready = '0;
  assign out_valid = '0;
  assign out = '0;

endmodule

module mrb_axim
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter bit Write = 1'b0,
    parameter type axi_req_t = mrb_pkg::axi_rd_req_t,
    parameter type axi_rsp_t = mrb_pkg::axi_rd_rsp_t
) (
    input logic clk,
    input logic rst_n,
    output axi_req_t axi_req,
    input axi_rsp_t axi_rsp,
    input logic miss_valid,
    input mem_req_t miss,
    output logic miss_ready,
    input logic aux_req_valid,
    input aux_req_t aux_req,
    output logic aux_req_ready,
    output logic beat_valid,
    output pipe_beat_t beat,
    input logic beat_ready,
    output logic fill_valid,
    output fill_beat_t fill,
    output logic aux_beat_valid,
    output aux_beat_t aux_beat,
    output logic beat_event
);

  assign axi_req = '0;
  assign miss_ready = '0;
  assign aux_req_ready = '0;
  assign beat_valid = '0;
  assign beat = '0;
  assign fill_valid = '0;
  assign fill = '0;
  assign aux_beat_valid = '0;
  assign aux_beat = '0;
  assign beat_event = '0;

endmodule

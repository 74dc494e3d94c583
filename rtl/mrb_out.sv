module mrb_out
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter type stream_req_t = mrb_pkg::stream_req_t,
    parameter type stream_rsp_t = mrb_pkg::stream_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic bag_valid,
    input bag_ctx_t bag,
    input logic job_end_valid,
    input job_end_t job_end,
    output logic job_end_ready,
    input logic [NumPorts-1:0] done_valid,
    input bag_done_t [NumPorts-1:0] done,
    output logic [NumPorts-1:0] drain_valid,
    output slot_t [NumPorts-1:0] drain_slot,
    input logic [NumPorts-1:0] drain_ready,
    input logic [NumPorts-1:0] acc_valid,
    input acc_beat_t [NumPorts-1:0] acc,
    output logic [NumPorts-1:0] acc_ready,
    output stream_req_t stream_req,
    input stream_rsp_t stream_rsp,
    output logic [NumPorts-1:0] slot_free_valid,
    output slot_free_t [NumPorts-1:0] slot_free,
    output logic [NumPorts-1:0] count_release_valid,
    output count_idx_t [NumPorts-1:0] count_release_idx,
    output logic job_done_valid,
    output job_done_t job_done,
    output logic stream_beat_event
);

  assign job_end_ready = '0;
  assign drain_valid = '0;
  assign drain_slot = '0;
  assign acc_ready = '0;
  assign stream_req = '0;
  assign slot_free_valid = '0;
  assign slot_free = '0;
  assign count_release_valid = '0;
  assign count_release_idx = '0;
  assign job_done_valid = '0;
  assign job_done = '0;
  assign stream_beat_event = '0;

endmodule

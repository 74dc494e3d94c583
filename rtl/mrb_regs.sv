module mrb_regs
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter bit Train = 1'b0,
    parameter type apb_req_t = mrb_pkg::apb_req_t,
    parameter type apb_rsp_t = mrb_pkg::apb_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input apb_req_t apb_req,
    output apb_rsp_t apb_rsp,
    output logic irq_done,
    output logic irq_error,
    output logic irq_event,
    output queue_cfg_t [MaxQueues-1:0] queue_cfg,
    output ring_idx_t [MaxQueues-1:0] queue_producer,
    input ring_idx_t [MaxQueues-1:0] queue_consumer,
    output logic stage_valid,
    output table_t stage_table,
    output tbl_desc_t stage_desc,
    output logic commit_valid,
    output table_t commit_table,
    input logic commit_ready,
    input logic commit_ack,
    input table_t commit_ack_table,
    input version_t commit_version,
    output table_t info_table,
    input version_t info_version,
    input version_t info_retired,
    input tbl_desc_t info_desc,
    input logic retire_event,
    output logic lock_cmd_valid,
    output lock_cmd_t lock_cmd,
    input logic lock_cmd_ready,
    input logic lock_ack,
    input logic release_ack,
    input logic job_done_valid,
    input job_done_t job_done,
    input logic [NumCounters-1:0][1:0] count_inc
);

  assign apb_rsp = '0;
  assign irq_done = '0;
  assign irq_error = '0;
  assign irq_event = '0;
  assign queue_cfg = '0;
  assign queue_producer = '0;
  assign stage_valid = '0;
  assign stage_table = '0;
  assign stage_desc = '0;
  assign commit_valid = '0;
  assign commit_table = '0;
  assign info_table = '0;
  assign lock_cmd_valid = '0;
  assign lock_cmd = '0;

endmodule

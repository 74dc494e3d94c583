module mrb_tblver
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic stage_valid,
    input table_t stage_table,
    input tbl_desc_t stage_desc,
    input logic commit_valid,
    input table_t commit_table,
    output logic commit_ready,
    output logic commit_ack,
    output table_t commit_ack_table,
    output version_t commit_version,
    input table_t info_table,
    output version_t info_version,
    output version_t info_retired,
    output tbl_desc_t info_desc,
    output logic retire_event,
    input table_t snap_table,
    output tbl_snapshot_t snap,
    input logic snap_take,
    input logic [NumPorts-1:0] count_release_valid,
    input count_idx_t [NumPorts-1:0] count_release_idx,
    input table_t [NumPorts-1:0] mark_table,
    output version_t [NumPorts-1:0] mark_version
);

  assign commit_ready = '0;
  assign commit_ack = '0;
  assign commit_ack_table = '0;
  assign commit_version = '0;
  assign info_version = '0;
  assign info_retired = '0;
  assign info_desc = '0;
  assign retire_event = '0;
  assign snap = '0;
  assign mark_version = '0;

endmodule

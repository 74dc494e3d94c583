module mrb_fetch
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input queue_cfg_t [MaxQueues-1:0] queue_cfg,
    input ring_idx_t [MaxQueues-1:0] queue_consumer,
    input logic [MaxQueues-1:0] job_pending,
    output logic job_take_valid,
    output queue_t job_take_queue,
    output logic [MaxQueues-1:0] offer_valid,
    output bag_offer_t [MaxQueues-1:0] offer,
    input logic grant_valid,
    input dispatch_grant_t grant,
    output logic grant_ready,
    output table_t snap_table,
    input tbl_snapshot_t snap,
    output logic snap_take,
    output logic bag_valid,
    output bag_ctx_t bag,
    output logic job_end_valid,
    output job_end_t job_end,
    input logic job_end_ready,
    output logic [NumPorts-1:0] aux_req_valid,
    output aux_req_t [NumPorts-1:0] aux_req,
    input logic [NumPorts-1:0] aux_req_ready,
    input logic [NumPorts-1:0] aux_beat_valid,
    input aux_beat_t [NumPorts-1:0] aux_beat,
    output logic [NumPorts-1:0] issue_valid,
    output row_req_t [NumPorts-1:0] issue,
    input logic [NumPorts-1:0] issue_ready,
    output logic [NumPorts-1:0] retire_valid,
    output row_retire_t [NumPorts-1:0] retire,
    input logic [NumPorts-1:0] retire_ready,
    input logic [NumPorts-1:0] park_valid,
    input slot_t [NumPorts-1:0] park_slot,
    input logic [NumPorts-1:0] unpark_valid,
    input slot_t [NumPorts-1:0] unpark_slot,
    input logic [NumPorts-1:0] head_valid,
    input head_update_t [NumPorts-1:0] head,
    input logic [NumPorts-1:0] window_release_valid,
    input beat_count_t [NumPorts-1:0] window_release_beats
);

  assign job_take_valid = '0;
  assign job_take_queue = '0;
  assign offer_valid = '0;
  assign offer = '0;
  assign grant_ready = '0;
  assign snap_table = '0;
  assign snap_take = '0;
  assign bag_valid = '0;
  assign bag = '0;
  assign job_end_valid = '0;
  assign job_end = '0;
  assign aux_req_valid = '0;
  assign aux_req = '0;
  assign issue_valid = '0;
  assign issue = '0;
  assign retire_valid = '0;
  assign retire = '0;

endmodule

module mrb_qsched
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input queue_cfg_t [MaxQueues-1:0] queue_cfg,
    input ring_idx_t [MaxQueues-1:0] queue_producer,
    output ring_idx_t [MaxQueues-1:0] queue_consumer,
    output logic [MaxQueues-1:0] job_pending,
    input logic job_take_valid,
    input queue_t job_take_queue,
    input logic [MaxQueues-1:0] offer_valid,
    input bag_offer_t [MaxQueues-1:0] offer,
    output logic grant_valid,
    output dispatch_grant_t grant,
    input logic grant_ready,
    input logic [NumPorts-1:0] slot_free_valid,
    input slot_free_t [NumPorts-1:0] slot_free
);

  assign queue_consumer = '0;
  assign job_pending = '0;
  assign grant_valid = '0;
  assign grant = '0;

endmodule

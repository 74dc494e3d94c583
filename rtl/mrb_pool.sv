module mrb_pool
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic bag_valid,
    input bag_ctx_t bag,
    input logic retire_valid,
    input row_retire_t retire,
    output logic retire_ready,
    input logic port_valid,
    input pipe_beat_t port_beat,
    output logic port_ready,
    input logic hit_valid,
    input pipe_beat_t hit_beat,
    output logic hit_ready,
    output logic deq_in_valid,
    output deq_in_t deq_in,
    input logic deq_in_ready,
    input logic deq_out_valid,
    input deq_out_t deq_out,
    output logic deq_out_ready,
    output logic delivered_valid,
    output logic delivered_epoch,
    output logic head_valid,
    output head_update_t head,
    output logic window_release_valid,
    output beat_count_t window_release_beats,
    output logic done_valid,
    output bag_done_t done,
    input logic drain_valid,
    input slot_t drain_slot,
    output logic drain_ready,
    output logic acc_valid,
    output acc_beat_t acc,
    input logic acc_ready
);

  assign retire_ready = '0;
  assign port_ready = '0;
  assign hit_ready = '0;
  assign deq_in_valid = '0;
  assign deq_in = '0;
  assign deq_out_ready = '0;
  assign delivered_valid = '0;
  assign delivered_epoch = '0;
  assign head_valid = '0;
  assign head = '0;
  assign window_release_valid = '0;
  assign window_release_beats = '0;
  assign done_valid = '0;
  assign done = '0;
  assign drain_ready = '0;
  assign acc_valid = '0;
  assign acc = '0;

endmodule

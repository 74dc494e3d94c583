module mrb_cache
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic [NumPorts-1:0] lookup_valid,
    input row_req_t [NumPorts-1:0] lookup,
    input logic [NumPorts-1:0] lookup_replay,
    output logic [NumPorts-1:0] lookup_ready,
    output logic [NumPorts-1:0] alloc_valid,
    output dedup_alloc_t [NumPorts-1:0] alloc,
    output logic [NumPorts-1:0] fill_done_valid,
    output fill_done_t [NumPorts-1:0] fill_done,
    output logic [NumPorts-1:0] miss_valid,
    output mem_req_t [NumPorts-1:0] miss,
    input logic [NumPorts-1:0] miss_ready,
    input logic [NumPorts-1:0] fill_valid,
    input fill_beat_t [NumPorts-1:0] fill,
    output logic [NumPorts-1:0] hit_valid,
    output pipe_beat_t [NumPorts-1:0] hit,
    input logic [NumPorts-1:0] hit_ready,
    input logic inval_valid,
    input row_inval_t inval,
    output logic inval_ready,
    output logic inval_done,
    output table_t [NumPorts-1:0] mark_table,
    input version_t [NumPorts-1:0] mark_version,
    output logic [NumPorts-1:0] hit_event,
    output logic [NumPorts-1:0] miss_event
);

  assign lookup_ready = '0;
  assign alloc_valid = '0;
  assign alloc = '0;
  assign fill_done_valid = '0;
  assign fill_done = '0;
  assign miss_valid = '0;
  assign miss = '0;
  assign hit_valid = '0;
  assign hit = '0;
  assign inval_ready = '0;
  assign inval_done = '0;
  assign mark_table = '0;
  assign hit_event = '0;
  assign miss_event = '0;

endmodule

module mrb_dedup
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic [NumPorts-1:0] req_valid,
    input row_req_t [NumPorts-1:0] req,
    output logic [NumPorts-1:0] req_ready,
    output logic [NumPorts-1:0] lookup_valid,
    output row_req_t [NumPorts-1:0] lookup,
    output logic [NumPorts-1:0] lookup_replay,
    input logic [NumPorts-1:0] lookup_ready,
    input logic [NumPorts-1:0] alloc_valid,
    input dedup_alloc_t [NumPorts-1:0] alloc,
    input logic [NumPorts-1:0] fill_done_valid,
    input fill_done_t [NumPorts-1:0] fill_done,
    output logic [NumPorts-1:0] merge_event
);

  assign req_ready = '0;
  assign lookup_valid = '0;
  assign lookup = '0;
  assign lookup_replay = '0;
  assign merge_event = '0;

endmodule

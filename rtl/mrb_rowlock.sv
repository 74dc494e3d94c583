module mrb_rowlock
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic lock_cmd_valid,
    input lock_cmd_t lock_cmd,
    output logic lock_cmd_ready,
    output logic lock_ack,
    output logic release_ack,
    input logic opt_cmd_valid,
    input lock_cmd_t opt_cmd,
    output logic opt_cmd_ready,
    output logic opt_lock_ack,
    output logic opt_release_ack,
    input logic [NumPorts-1:0] req_valid,
    input row_req_t [NumPorts-1:0] req,
    output logic [NumPorts-1:0] req_ready,
    output logic [NumPorts-1:0] checked_valid,
    output row_req_t [NumPorts-1:0] checked,
    input logic [NumPorts-1:0] checked_ready,
    output logic [NumPorts-1:0] park_valid,
    output slot_t [NumPorts-1:0] park_slot,
    output logic [NumPorts-1:0] unpark_valid,
    output slot_t [NumPorts-1:0] unpark_slot,
    input logic [NumPorts-1:0] delivered_valid,
    input logic [NumPorts-1:0] delivered_epoch,
    output logic inval_valid,
    output row_inval_t inval,
    input logic inval_ready,
    input logic inval_done,
    output logic [NumPorts-1:0] hold_event
);

  assign lock_cmd_ready = '0;
  assign lock_ack = '0;
  assign release_ack = '0;
  assign opt_cmd_ready = '0;
  assign opt_lock_ack = '0;
  assign opt_release_ack = '0;
  assign req_ready = '0;
  assign checked_valid = '0;
  assign checked = '0;
  assign park_valid = '0;
  assign park_slot = '0;
  assign unpark_valid = '0;
  assign unpark_slot = '0;
  assign inval_valid = '0;
  assign inval = '0;
  assign hold_event = '0;

endmodule

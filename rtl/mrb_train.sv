module mrb_train
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbTrainCfg,
    parameter type apb_req_t = mrb_pkg::apb_req_t,
    parameter type apb_rsp_t = mrb_pkg::apb_rsp_t,
    parameter type axi_req_t = mrb_pkg::axi_req_t,
    parameter type axi_rsp_t = mrb_pkg::axi_rsp_t
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  apb_req_t                apb_req,
    output apb_rsp_t                apb_rsp,
    output logic                    irq_done,
    output logic                    irq_error,
    output logic                    irq_event,
    output axi_req_t [NumPorts-1:0] mem_req,
    input  axi_rsp_t [NumPorts-1:0] mem_rsp
);

  // no stream in this variant, vectors and records go to memory
  mrb_core #(
      .Cfg         (Cfg),
      .Train       (1'b1),
      .apb_req_t   (apb_req_t),
      .apb_rsp_t   (apb_rsp_t),
      .axi_req_t   (axi_req_t),
      .axi_rsp_t   (axi_rsp_t),
      .stream_req_t(mrb_pkg::stream_req_t),
      .stream_rsp_t(mrb_pkg::stream_rsp_t)
  ) u_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp),
      .irq_done  (irq_done),
      .irq_error (irq_error),
      .irq_event (irq_event),
      .mem_req   (mem_req),
      .mem_rsp   (mem_rsp),
      .stream_req(),
      .stream_rsp('0)
  );

endmodule

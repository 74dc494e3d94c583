module mrb_infer
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter type apb_req_t = mrb_pkg::apb_req_t,
    parameter type apb_rsp_t = mrb_pkg::apb_rsp_t,
    parameter type axi_req_t = mrb_pkg::axi_rd_req_t,
    parameter type axi_rsp_t = mrb_pkg::axi_rd_rsp_t,
    parameter type stream_req_t = mrb_pkg::stream_req_t,
    parameter type stream_rsp_t = mrb_pkg::stream_rsp_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  apb_req_t                   apb_req,
    output apb_rsp_t                   apb_rsp,
    output logic                       irq_done,
    output logic                       irq_error,
    output logic                       irq_event,
    output axi_req_t    [NumPorts-1:0] mem_req,
    input  axi_rsp_t    [NumPorts-1:0] mem_rsp,
    output stream_req_t                stream_req,
    input  stream_rsp_t                stream_rsp
);

  // the core drives idle write channels in this variant
  /* verilator lint_off UNUSEDSIGNAL */
  mrb_pkg::axi_req_t [NumPorts-1:0] core_req;
  /* verilator lint_on UNUSEDSIGNAL */
  mrb_pkg::axi_rsp_t [NumPorts-1:0] core_rsp;

  mrb_core #(
      .Cfg         (Cfg),
      .Train       (1'b0),
      .apb_req_t   (apb_req_t),
      .apb_rsp_t   (apb_rsp_t),
      .axi_req_t   (mrb_pkg::axi_req_t),
      .axi_rsp_t   (mrb_pkg::axi_rsp_t),
      .stream_req_t(stream_req_t),
      .stream_rsp_t(stream_rsp_t)
  ) u_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp),
      .irq_done  (irq_done),
      .irq_error (irq_error),
      .irq_event (irq_event),
      .mem_req   (core_req),
      .mem_rsp   (core_rsp),
      .stream_req(stream_req),
      .stream_rsp(stream_rsp)
  );

  // read channels only
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    always_comb begin
      mem_req[port] = '0;
      mem_req[port].ar = core_req[port].ar;
      mem_req[port].ar_valid = core_req[port].ar_valid;
      mem_req[port].r_ready = core_req[port].r_ready;
      core_rsp[port] = '0;
      core_rsp[port].ar_ready = mem_rsp[port].ar_ready;
      core_rsp[port].r = mem_rsp[port].r;
      core_rsp[port].r_valid = mem_rsp[port].r_valid;
    end
  end

endmodule

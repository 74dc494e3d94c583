module mrb_axim
  import mrb_pkg::*;
  import mrb_axim_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter bit Write = 1'b0,
    parameter type axi_req_t = mrb_pkg::axi_rd_req_t,
    parameter type axi_rsp_t = mrb_pkg::axi_rd_rsp_t
) (
    input logic clk,
    input logic rst_n,
    output axi_req_t axi_req,
    input axi_rsp_t axi_rsp,
    input logic miss_valid,
    input mem_req_t miss,
    output logic miss_ready,
    input logic aux_req_valid,
    input aux_req_t aux_req,
    output logic aux_req_ready,
    output logic beat_valid,
    output pipe_beat_t beat,
    input logic beat_ready,
    output logic fill_valid,
    output fill_beat_t fill,
    output logic aux_beat_valid,
    output aux_beat_t aux_beat,
    output logic beat_event
);

  localparam int unsigned Ids = Cfg.read_ids;

  axi_ax_t ar;
  logic ar_valid;
  logic r_ready;
  logic ctx_write;
  axi_id_t ctx_write_id;
  axim_ctx_t ctx_wdata;
  logic ctx_read;
  axi_id_t ctx_read_id;
  axim_ctx_t ctx_rdata;
  logic free_valid;
  axi_id_t free_id;

  mrb_axim_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .miss_valid   (miss_valid),
      .miss         (miss),
      .miss_ready   (miss_ready),
      .aux_req_valid(aux_req_valid),
      .aux_req      (aux_req),
      .aux_req_ready(aux_req_ready),
      .ar           (ar),
      .ar_valid     (ar_valid),
      .ar_ready     (axi_rsp.ar_ready),
      .ctx_write    (ctx_write),
      .ctx_id       (ctx_write_id),
      .ctx          (ctx_wdata),
      .free_valid   (free_valid),
      .free_id      (free_id)
  );

  mrb_ram_1r1w #(
      .Width($bits(axim_ctx_t)),
      .Depth(Ids)
  ) u_context (
      .clk         (clk),
      .read_enable (ctx_read),
      .read_addr   (ctx_read_id),
      .rdata       (ctx_rdata),
      .write_enable(ctx_write),
      .write_addr  (ctx_write_id),
      .wdata       (ctx_wdata)
  );

  mrb_axim_resp #(
      .Cfg(Cfg)
  ) u_resp (
      .clk           (clk),
      .rst_n         (rst_n),
      .r             (axi_rsp.r),
      .r_valid       (axi_rsp.r_valid),
      .r_ready       (r_ready),
      .ctx_read      (ctx_read),
      .ctx_read_id   (ctx_read_id),
      .ctx           (ctx_rdata),
      .alloc_valid   (ctx_write),
      .alloc_id      (ctx_write_id),
      .beat_valid    (beat_valid),
      .beat          (beat),
      .beat_ready    (beat_ready),
      .fill_valid    (fill_valid),
      .fill          (fill),
      .aux_beat_valid(aux_beat_valid),
      .aux_beat      (aux_beat),
      .beat_event    (beat_event),
      .free_valid    (free_valid),
      .free_id       (free_id)
  );

  // write channels of the training variant stay idle
  always_comb begin
    axi_req = '0;
    axi_req.ar = ar;
    axi_req.ar_valid = ar_valid;
    axi_req.r_ready = r_ready;
  end

`ifndef SYNTHESIS
  initial begin
    assert (!Write)
    else $fatal(1, "mrb_axim: write channels are not built");
    assert (Ids <= 2 ** AxiIdWidth)
    else $fatal(1, "mrb_axim: more read IDs than the ID width holds");
  end
`endif

endmodule

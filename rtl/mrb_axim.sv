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
    // the write response channels are unused when Write is clear
    /* verilator lint_off UNUSEDSIGNAL */
    input axi_rsp_t axi_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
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
    input logic opt_read_valid,
    input opt_read_t opt_read,
    output logic opt_read_ready,
    output logic opt_beat_valid,
    output opt_beat_t opt_beat,
    input logic [NumWriteClients-1:0] wr_run_valid,
    input write_run_t [NumWriteClients-1:0] wr_run,
    output logic [NumWriteClients-1:0] wr_run_ready,
    input logic [NumWriteClients-1:0] wr_beat_valid,
    input write_beat_t [NumWriteClients-1:0] wr_beat,
    output logic [NumWriteClients-1:0] wr_beat_ready,
    output logic [NumWriteClients-1:0] wr_done_valid,
    output write_done_t [NumWriteClients-1:0] wr_done,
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
      .opt_read_valid(opt_read_valid),
      .opt_read      (opt_read),
      .opt_read_ready(opt_read_ready),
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
      .opt_beat_valid(opt_beat_valid),
      .opt_beat      (opt_beat),
      .beat_event    (beat_event),
      .free_valid    (free_valid),
      .free_id       (free_id)
  );

  // write side of the training variant
  if (Write) begin : g_write
    axi_ax_t aw;
    logic aw_valid;
    axi_w_t w;
    logic w_valid;
    logic b_ready;

    mrb_axim_write #(
        .Cfg(Cfg)
    ) u_write (
        .clk       (clk),
        .rst_n     (rst_n),
        .run_valid (wr_run_valid),
        .run       (wr_run),
        .run_ready (wr_run_ready),
        .beat_valid(wr_beat_valid),
        .beat      (wr_beat),
        .beat_ready(wr_beat_ready),
        .done_valid(wr_done_valid),
        .done      (wr_done),
        .aw        (aw),
        .aw_valid  (aw_valid),
        .aw_ready  (axi_rsp.aw_ready),
        .w         (w),
        .w_valid   (w_valid),
        .w_ready   (axi_rsp.w_ready),
        .b         (axi_rsp.b),
        .b_valid   (axi_rsp.b_valid),
        .b_ready   (b_ready)
    );

    always_comb begin
      axi_req = '0;
      axi_req.aw = aw;
      axi_req.aw_valid = aw_valid;
      axi_req.w = w;
      axi_req.w_valid = w_valid;
      axi_req.b_ready = b_ready;
      axi_req.ar = ar;
      axi_req.ar_valid = ar_valid;
      axi_req.r_ready = r_ready;
    end
  end else begin : g_read_only
    // write clients see no ready and no completion
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_write;
    assign unused_write = ^{wr_run_valid, wr_run, wr_beat_valid, wr_beat};
    /* verilator lint_on UNUSEDSIGNAL */

    assign wr_run_ready  = '0;
    assign wr_beat_ready = '0;
    assign wr_done_valid = '0;
    assign wr_done       = '0;

    always_comb begin
      axi_req = '0;
      axi_req.ar = ar;
      axi_req.ar_valid = ar_valid;
      axi_req.r_ready = r_ready;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (!Write || Cfg.write_ids <= 2 ** AxiIdWidth)
    else $fatal(1, "mrb_axim: more write IDs than the ID width holds");
    assert (Ids <= 2 ** AxiIdWidth)
    else $fatal(1, "mrb_axim: more read IDs than the ID width holds");
  end
`endif

endmodule

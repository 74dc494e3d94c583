module mrb_layout_axim_train
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbTrainCfg
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    output mrb_pkg::axi_req_t                       axi_req,
    input  mrb_pkg::axi_rsp_t                       axi_rsp,
    input  logic                                    miss_valid,
    input  mem_req_t                                miss,
    output logic                                    miss_ready,
    input  logic                                    aux_req_valid,
    input  aux_req_t                                aux_req,
    output logic                                    aux_req_ready,
    output logic                                    beat_valid,
    output pipe_beat_t                              beat,
    input  logic                                    beat_ready,
    output logic                                    fill_valid,
    output fill_beat_t                              fill,
    output logic                                    aux_beat_valid,
    output aux_beat_t                               aux_beat,
    input  logic                                    opt_read_valid,
    input  opt_read_t                               opt_read,
    output logic                                    opt_read_ready,
    output logic                                    opt_beat_valid,
    output opt_beat_t                               opt_beat,
    input  logic              [NumWriteClients-1:0] wr_run_valid,
    input  write_run_t        [NumWriteClients-1:0] wr_run,
    output logic              [NumWriteClients-1:0] wr_run_ready,
    input  logic              [NumWriteClients-1:0] wr_beat_valid,
    input  write_beat_t       [NumWriteClients-1:0] wr_beat,
    output logic              [NumWriteClients-1:0] wr_beat_ready,
    output logic              [NumWriteClients-1:0] wr_done_valid,
    output write_done_t       [NumWriteClients-1:0] wr_done,
    output logic                                    beat_event
);

  // The flow sets no type parameter, so this top gives the memory port of
  // mrb_train with its write channels to the layout.
  mrb_axim #(
      .Cfg      (Cfg),
      .Write    (1'b1),
      .axi_req_t(mrb_pkg::axi_req_t),
      .axi_rsp_t(mrb_pkg::axi_rsp_t)
  ) u_axim (
      .clk           (clk),
      .rst_n         (rst_n),
      .axi_req       (axi_req),
      .axi_rsp       (axi_rsp),
      .miss_valid    (miss_valid),
      .miss          (miss),
      .miss_ready    (miss_ready),
      .aux_req_valid (aux_req_valid),
      .aux_req       (aux_req),
      .aux_req_ready (aux_req_ready),
      .beat_valid    (beat_valid),
      .beat          (beat),
      .beat_ready    (beat_ready),
      .fill_valid    (fill_valid),
      .fill          (fill),
      .aux_beat_valid(aux_beat_valid),
      .aux_beat      (aux_beat),
      .opt_read_valid(opt_read_valid),
      .opt_read      (opt_read),
      .opt_read_ready(opt_read_ready),
      .opt_beat_valid(opt_beat_valid),
      .opt_beat      (opt_beat),
      .wr_run_valid  (wr_run_valid),
      .wr_run        (wr_run),
      .wr_run_ready  (wr_run_ready),
      .wr_beat_valid (wr_beat_valid),
      .wr_beat       (wr_beat),
      .wr_beat_ready (wr_beat_ready),
      .wr_done_valid (wr_done_valid),
      .wr_done       (wr_done),
      .beat_event    (beat_event)
  );

endmodule

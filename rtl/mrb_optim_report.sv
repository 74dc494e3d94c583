module mrb_optim_report
  import mrb_pkg::*;
  import mrb_optim_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbTrainCfg,
    parameter int unsigned SkipQueueDepth = 4,
    localparam int unsigned NumTickets = Cfg.optim_rows,
    localparam int unsigned SkipCountWidth = $clog2(SkipQueueDepth + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             alloc_valid,
    input  opt_ticket_t                      alloc_ticket,
    input  opt_report_t                      alloc_report,
    input  logic                             release_valid,
    input  opt_ticket_t                      release_ticket,
    input  logic                             skip_valid,
    input  opt_skip_t                        skip,
    output logic        [SkipCountWidth-1:0] skip_count,
    input  logic        [    NumTickets-1:0] error_mask,
    output logic                             finished_valid,
    output opt_ticket_t                      finished_ticket,
    output logic                             grad_done_valid,
    output grad_done_t                       grad_done,
    output logic                             count_release_valid,
    output count_idx_t                       count_release_idx
);

  opt_report_t report_rdata;
  logic report_read;
  opt_ticket_t report_ticket;
  opt_ticket_t done_head;
  logic done_valid;
  opt_skip_t skip_head;
  logic skip_head_valid;
  logic skip_pop;
  logic report_stage_q;
  logic report_skip_q;
  opt_skip_t report_skip_data_q;
  opt_ticket_t report_ticket_q;

  mrb_ram_1r1w #(
      .Width($bits(opt_report_t)),
      .Depth(NumTickets)
  ) u_reports (
      .clk         (clk),
      .read_enable (report_read),
      .read_addr   (report_ticket),
      .rdata       (report_rdata),
      .write_enable(alloc_valid),
      .write_addr  (alloc_ticket),
      .wdata       (alloc_report)
  );

  mrb_fifo #(
      .T             (opt_ticket_t),
      .Depth         (NumTickets),
      .PushNeverWaits(1'b1)
  ) u_done_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (release_ticket),
      .push_valid(release_valid),
      .push_ready(),
      .pop_data  (done_head),
      .pop_valid (done_valid),
      .pop_ready (report_read),
      .count     ()
  );

  mrb_fifo #(
      .T             (opt_skip_t),
      .Depth         (SkipQueueDepth),
      .PushNeverWaits(1'b1)
  ) u_skip_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (skip),
      .push_valid(skip_valid),
      .push_ready(),
      .pop_data  (skip_head),
      .pop_valid (skip_head_valid),
      .pop_ready (skip_pop),
      .count     (skip_count)
  );

  assign report_read = done_valid;
  assign report_ticket = done_head;
  assign skip_pop = !done_valid && skip_head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_stage_q      <= 1'b0;
      report_skip_q       <= 1'b0;
      report_skip_data_q  <= '0;
      report_ticket_q     <= '0;
      grad_done_valid     <= 1'b0;
      grad_done           <= '0;
      count_release_valid <= 1'b0;
      count_release_idx   <= '0;
    end else begin
      report_stage_q      <= report_read || skip_pop;
      report_skip_q       <= skip_pop;
      report_skip_data_q  <= skip_head;
      report_ticket_q     <= done_head;
      grad_done_valid     <= report_stage_q;
      count_release_valid <= report_stage_q;
      if (report_skip_q) begin
        grad_done <= '{
            queue_id: report_skip_data_q.report.queue_id,
            job: report_skip_data_q.report.job,
            bag: report_skip_data_q.report.bag,
            error: report_skip_data_q.error
        };
        count_release_idx <= report_skip_data_q.report.count_idx;
      end else begin
        grad_done <= '{
            queue_id: report_rdata.queue_id,
            job: report_rdata.job,
            bag: report_rdata.bag,
            error: error_mask[report_ticket_q]
        };
        count_release_idx <= report_rdata.count_idx;
      end
    end
  end

  assign finished_valid  = report_stage_q && !report_skip_q;
  assign finished_ticket = report_ticket_q;

endmodule

module mrb_optim_credit_check
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbTrainCfg
) (
    input logic clk,
    input logic rst_n
);

  // mrb_out's credit is the optimizer's whole space whenever no header is on its way, the
  // optimizer holds nothing and no credit is in flight
  begin : g_check
    localparam int unsigned NumTickets = Cfg.optim_rows;
    localparam int unsigned GradBlocks = opt_grad_ring_blocks(Cfg.optim_beats);
    localparam int unsigned RowBlocks = opt_row_ring_blocks(Cfg.optim_beats);

    logic take;
    logic arrive;
    logic idle;
    int unsigned headers_q;

    assign take = u_out.g_write.u_credit.take_q;
    assign arrive = g_optim.u_optim.u_intake.header_take;
    assign idle = headers_q == 0 && !take && !g_optim.u_optim.credit_valid &&
        32'(g_optim.u_optim.free_tickets) == NumTickets && g_optim.u_optim.grad_used_q == '0 &&
        g_optim.u_optim.row_used_q == '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) headers_q <= 0;
      else headers_q <= headers_q + 32'(take) - 32'(arrive);
    end

    mrb_optim_credit_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        idle |-> 32'(u_out.g_write.u_credit.tickets_q) == NumTickets &&
        32'(u_out.g_write.u_credit.grad_q) == GradBlocks &&
        32'(u_out.g_write.u_credit.row_q[0]) == RowBlocks &&
        32'(u_out.g_write.u_credit.row_q[1]) == RowBlocks);
    mrb_optim_credit_headers :
    assert property (@(posedge clk) disable iff (!rst_n) headers_q != 0 || !arrive);
  end

endmodule

bind mrb_core mrb_optim_credit_check #(
    .Cfg(Cfg)
) u_optim_credit_check (
    .clk  (clk),
    .rst_n(rst_sync_n)
);

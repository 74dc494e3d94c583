module mrb_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic [Stages-1:0] chain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_sync_n = chain_q[Stages-1];

`ifndef SYNTHESIS
  initial
    assert (Stages >= 2)
    else $fatal(1, "mrb_rst_sync: at least two stages");
`endif

endmodule

module mrb_rr_arb #(
    parameter int unsigned Width = 4,
    localparam int unsigned IndexWidth = Width > 1 ? $clog2(Width) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [     Width-1:0] request,
    input  logic                  advance,
    output logic [     Width-1:0] grant,
    output logic [IndexWidth-1:0] grant_index,
    output logic                  grant_valid
);

  logic [Width-1:0] mask_q;
  logic [Width-1:0] masked;
  logic [Width-1:0] pick;

  assign masked = request & mask_q;

  // lowest set bit, from the masked vector first. The index is an OR of the one-hot grant
  // rather than a priority chain, to keep it shallow for wide arbiters.
  always_comb begin
    pick = masked != '0 ? masked & (~masked + 1'b1) : request & (~request + 1'b1);
    grant_index = '0;
    for (int i = 0; i < Width; i++) begin
      grant_index = grant_index | (pick[i] ? IndexWidth'(i) : '0);
    end
  end

  assign grant = pick;
  assign grant_valid = request != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && grant_valid) begin
      mask_q <= ~((pick << 1) - 1'b1);
    end
  end

`ifndef SYNTHESIS
  mrb_rr_arb_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  mrb_rr_arb_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);
`endif

endmodule

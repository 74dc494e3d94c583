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
  logic [Width-1:0] masked_seen;
  logic [Width-1:0] request_seen;
  logic [Width-1:0] pick;

  // set from the lowest set bit upwards
  function automatic logic [Width-1:0] spread(input logic [Width-1:0] bits);
    logic [Width-1:0] seen;
    seen = bits;
    for (int step = 1; step < Width; step = step * 2) seen = seen | (seen << step);
    return seen;
  endfunction

  assign masked = request & mask_q;
  assign masked_seen = spread(masked);
  assign request_seen = spread(request);

  // lowest set bit, from the masked vector first. Both the pick and its index
  // come from log-depth prefix ORs rather than a carry chain or a priority
  // chain, to keep them shallow for wide arbiters.
  always_comb begin
    pick = masked_seen[Width-1] ? masked & ~(masked_seen << 1) : request & ~(request_seen << 1);
    grant_index = '0;
    for (int i = 0; i < Width; i++) begin
      grant_index = grant_index | (pick[i] ? IndexWidth'(i) : '0);
    end
  end

  assign grant = pick;
  assign grant_valid = request != '0;

  // the next mask holds every bit above the pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && grant_valid) begin
      mask_q <= masked_seen[Width-1] ? masked_seen << 1 : request_seen << 1;
    end
  end

`ifndef SYNTHESIS
  mrb_rr_arb_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  mrb_rr_arb_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);
`endif

endmodule

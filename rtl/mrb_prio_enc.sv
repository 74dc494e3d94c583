module mrb_prio_enc #(
    parameter int unsigned Width = 4,
    localparam int unsigned IndexWidth = Width > 1 ? $clog2(Width) : 1
) (
    input  logic [     Width-1:0] request,
    output logic [     Width-1:0] grant,
    output logic [IndexWidth-1:0] grant_index,
    output logic                  grant_valid,
    output logic [     Width-1:0] above
);

  logic [Width-1:0] seen;

  // prefix ORs from the lowest set bit upwards, log depth in Width
  always_comb begin
    seen = request;
    for (int step = 1; step < Width; step = step * 2) seen = seen | (seen << step);
  end

  // the index is an OR of the one-hot grant, not a priority chain
  always_comb begin
    grant = request & ~(seen << 1);
    grant_index = '0;
    for (int i = 0; i < Width; i++) begin
      grant_index = grant_index | (grant[i] ? IndexWidth'(i) : '0);
    end
  end

  assign grant_valid = seen[Width-1];
  assign above = seen << 1;

`ifndef SYNTHESIS
  mrb_prio_enc_onehot :
  assert final ($onehot0(grant));
  mrb_prio_enc_lowest :
  assert final (((grant - 1'b1) & request) == '0);
`endif

endmodule

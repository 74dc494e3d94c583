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
  logic [Width-1:0] masked_grant;
  logic [Width-1:0] masked_above;
  logic [Width-1:0] request_grant;
  logic [Width-1:0] request_above;
  logic [IndexWidth-1:0] masked_index;
  logic [IndexWidth-1:0] request_index;
  logic masked_valid;
  logic [Width-1:0] pick_above;

  assign masked = request & mask_q;

  // lowest request at or above the mask first, else the lowest request
  mrb_prio_enc #(
      .Width(Width)
  ) u_masked_enc (
      .request(masked),
      .grant(masked_grant),
      .grant_index(masked_index),
      .grant_valid(masked_valid),
      .above(masked_above)
  );

  mrb_prio_enc #(
      .Width(Width)
  ) u_request_enc (
      .request(request),
      .grant(request_grant),
      .grant_index(request_index),
      .grant_valid(grant_valid),
      .above(request_above)
  );

  assign grant = masked_valid ? masked_grant : request_grant;
  assign grant_index = masked_valid ? masked_index : request_index;

  // An advance moves the mask above the pick. Without one the mask moves up to the pick
  // itself, so a request that arrives between the old mask and the pick does not take the
  // grant from it.
  assign pick_above = masked_valid ? masked_above : request_above;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (grant_valid) begin
      mask_q <= advance ? pick_above : pick_above | grant;
    end
  end

`ifndef SYNTHESIS
  logic grant_hold_q;
  logic [Width-1:0] grant_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_hold_q <= 1'b0;
      grant_held_q <= '0;
    end else begin
      grant_hold_q <= grant_valid && !advance;
      grant_held_q <= grant;
    end
  end

  mrb_rr_arb_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_hold_q && (request & grant_held_q) != '0 |-> grant == grant_held_q);
  mrb_rr_arb_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  mrb_rr_arb_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);
`endif

endmodule

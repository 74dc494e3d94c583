module mrb_rr_arb_formal (
    input logic clk,
    input logic [3:0] request,
    input logic advance
);

  localparam int unsigned Width = 4;
  localparam int unsigned IndexWidth = $clog2(Width);
  localparam int unsigned WaitWidth = 3;

  logic rst_n;
  logic reset_done_q = 1'b0;

  logic [Width-1:0] grant;
  logic [IndexWidth-1:0] grant_index;
  logic grant_valid;
  logic taken;

  // grants to others seen by each waiting request
  logic [Width-1:0][WaitWidth-1:0] wait_q;
  logic [Width-1:0] holding_q;

  // reset in the first cycle only
  always_ff @(posedge clk) reset_done_q <= 1'b1;
  assign rst_n = reset_done_q;

  mrb_rr_arb #(
      .Width(Width)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign taken = advance && grant_valid;

  // a request is held until it is granted and taken
  always_comb begin
    for (int i = 0; i < Width; i++) begin
      if (holding_q[i]) assume (request[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
      holding_q <= '0;
    end else begin
      for (int i = 0; i < Width; i++) begin
        holding_q[i] <= request[i] && !(taken && grant[i]);
        if (!request[i] || taken && grant[i]) begin
          wait_q[i] <= '0;
        end else if (taken) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end

  // the grant of the last cycle, when it was not taken
  logic hold_q;
  logic [Width-1:0] grant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q  <= 1'b0;
      grant_q <= '0;
    end else begin
      hold_q  <= grant_valid && !advance;
      grant_q <= grant;
    end
  end

  // properties
  grant_onehot :
  assert property (@(posedge clk) !rst_n || (grant & (grant - 1'b1)) == '0);
  grant_requested :
  assert property (@(posedge clk) !rst_n || (grant & ~request) == '0);
  grant_index_match :
  assert property (@(posedge clk) !rst_n || !grant_valid || grant[grant_index]);
  grant_stable :
  assert property (@(posedge clk) !rst_n || !hold_q || grant == grant_q);
  wait_bound :
  assert property (@(posedge clk) !rst_n || wait_q[0] < Width && wait_q[1] < Width &&
    wait_q[2] < Width && wait_q[3] < Width);

endmodule

module mrb_cache_inval
  import mrb_pkg::*;
  import mrb_cache_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    localparam int unsigned SetWidth = $clog2(Cfg.cache_sets)
) (
    input logic clk,
    input logic rst_n,
    input logic inval_valid,
    input row_inval_t inval,
    output logic inval_ready,
    output logic inval_done,
    output logic active,
    output table_t active_table,
    output row_t active_row,
    output logic mark_valid,
    output logic tag_valid,
    output logic [SetWidth-1:0] tag_set,
    input logic tag_grant,
    input line_tag_t [Cfg.cache_ways-1:0] tag_line,
    input logic [Cfg.cache_ways-1:0] tag_line_valid,
    output logic clear_valid,
    output logic [SetWidth-1:0] clear_set,
    output logic [Cfg.cache_ways-1:0] clear_ways
);

  localparam int unsigned Ways = Cfg.cache_ways;
  localparam int unsigned SettleCycles = 3;

  typedef enum logic [1:0] {
    InvalIdle,
    InvalMark,
    InvalWalk,
    InvalSettle
  } inval_state_e;

  inval_state_e state_q;
  row_inval_t target_q;
  logic [SetWidth-1:0] base_q;
  line_idx_t line_q;
  logic [1:0] settle_q;
  logic s1_valid_q;
  line_idx_t s1_line_q;
  logic [SetWidth-1:0] s1_set_q;
  logic [Ways-1:0] s1_match;

  assign inval_ready = state_q == InvalIdle;
  assign active = state_q != InvalIdle;
  assign active_table = target_q.table_id;
  assign active_row = target_q.row;
  assign mark_valid = state_q == InvalMark;
  assign tag_valid = state_q == InvalWalk;
  assign tag_set = base_q ^ SetWidth'(line_q);
  assign inval_done = state_q == InvalSettle && settle_q == 2'(SettleCycles - 1);

  // every version of the line sits in the one set
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      s1_match[w] = tag_line_valid[w] && tag_line[w].table_id == target_q.table_id &&
          tag_line[w].row == target_q.row && tag_line[w].line == s1_line_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= InvalIdle;
      target_q <= '0;
      base_q <= '0;
      line_q <= '0;
      settle_q <= '0;
      s1_valid_q <= 1'b0;
      s1_line_q <= '0;
      s1_set_q <= '0;
      clear_valid <= 1'b0;
      clear_set <= '0;
      clear_ways <= '0;
    end else begin
      s1_valid_q <= tag_valid && tag_grant;
      s1_line_q <= line_q;
      s1_set_q <= tag_set;
      clear_valid <= s1_valid_q && s1_match != '0;
      clear_set <= s1_set_q;
      clear_ways <= s1_match;
      case (state_q)
        InvalIdle: begin
          if (inval_valid) begin
            state_q  <= InvalMark;
            target_q <= inval;
            base_q   <= SetWidth'(base_set(inval.table_id, inval.row, SetWidth));
          end
        end
        InvalMark: begin
          state_q <= InvalWalk;
          line_q  <= '0;
        end
        InvalWalk: begin
          if (tag_grant) begin
            line_q <= line_q + 1'b1;
            if (line_q == line_idx_t'(MaxRowLines - 1)) begin
              state_q  <= InvalSettle;
              settle_q <= '0;
            end
          end
        end
        default: begin
          settle_q <= settle_q + 1'b1;
          if (inval_done) state_q <= InvalIdle;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  mrb_cache_inval_known :
  assert property (@(posedge clk) disable iff (!rst_n) inval_valid |-> !$isunknown(inval));
  mrb_cache_inval_clear_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) inval_done |-> !s1_valid_q && !clear_valid);
`endif

endmodule

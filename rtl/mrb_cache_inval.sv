module mrb_cache_inval
  import mrb_pkg::*;
  import mrb_cache_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    localparam int unsigned SetWidth = $clog2(Cfg.cache_sets),
    localparam int unsigned BankSetWidth = $clog2(Cfg.cache_sets / Cfg.cache_banks),
    localparam int unsigned TableIndexWidth = $clog2(Cfg.num_tables)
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

    // allocations, for the line count of each table
    input logic [NumPorts-1:0] install_valid,
    input table_t [NumPorts-1:0] install_table,
    input line_count_t [NumPorts-1:0] install_lines,

    // one tag read lane per bank
    output logic [Cfg.cache_banks-1:0] tag_valid,
    output logic [Cfg.cache_banks-1:0][BankSetWidth-1:0] tag_addr,
    input logic [Cfg.cache_banks-1:0] tag_grant,
    input line_tag_t [Cfg.cache_banks-1:0][Cfg.cache_ways-1:0] tag_line,
    input logic [Cfg.cache_banks-1:0][Cfg.cache_ways-1:0] tag_line_valid,
    output logic [Cfg.cache_banks-1:0] clear_valid,
    output logic [Cfg.cache_banks-1:0][BankSetWidth-1:0] clear_addr,
    output logic [Cfg.cache_banks-1:0][Cfg.cache_ways-1:0] clear_ways
);

  localparam int unsigned Ways = Cfg.cache_ways;
  localparam int unsigned Banks = Cfg.cache_banks;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned Rounds = (MaxRowLines + Banks - 1) / Banks;
  localparam int unsigned RoundWidth = Rounds > 1 ? $clog2(Rounds) : 1;
  localparam int unsigned SettleCycles = 3;

  typedef enum logic [1:0] {
    InvalIdle,
    InvalWalk,
    InvalSettle
  } inval_state_e;

  inval_state_e state_q;
  row_inval_t target_q;
  logic [SetWidth-1:0] base_q;
  line_count_t lines_q;
  logic [RoundWidth-1:0] round_q;
  logic [Banks-1:0] granted_q;
  logic [1:0] settle_q;
  line_count_t [Cfg.num_tables-1:0] table_lines_q;
  logic [NumPorts-1:0] install_valid_q;
  table_t [NumPorts-1:0] install_table_q;
  line_count_t [NumPorts-1:0] install_lines_q;

  logic [Banks-1:0][31:0] lane_line;
  logic [Banks-1:0][SetWidth-1:0] lane_set;
  logic [Banks-1:0] lane_need;
  logic last_round;
  logic round_done;

  logic [Banks-1:0] s0_valid_q;
  line_idx_t [Banks-1:0] s0_line_q;
  logic [Banks-1:0][SetWidth-1:0] s0_set_q;
  logic [Banks-1:0] s1_valid_q;
  line_idx_t [Banks-1:0] s1_line_q;
  logic [Banks-1:0][SetWidth-1:0] s1_set_q;
  logic [Banks-1:0][Ways-1:0] s1_match;

  assign inval_ready = state_q == InvalIdle;
  assign active = state_q != InvalIdle;
  assign active_table = target_q.table_id;
  assign active_row = target_q.row;
  assign inval_done = state_q == InvalSettle && settle_q == 2'(SettleCycles - 1);

  // Records of the row are dropped in every walk cycle. No record of the row
  // can be created while the walk is active, so only the first mark counts.
  assign mark_valid = state_q == InvalWalk;

  // Line l of a row is in set base ^ l, so the lines of one round fall in
  // distinct banks and each bank reads its own line.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      lane_line[b] = 32'(round_q) * Banks + (32'(b) ^ 32'(base_q[BankWidth-1:0]));
      lane_set[b]  = base_q ^ SetWidth'(lane_line[b]);
      lane_need[b] = state_q == InvalWalk && lane_line[b] < 32'(lines_q) && !granted_q[b];
      tag_valid[b] = lane_need[b];
      tag_addr[b]  = lane_set[b][SetWidth-1:BankWidth];
    end
    last_round = (32'(round_q) + 1) * Banks >= 32'(lines_q);
    round_done = (lane_need & ~tag_grant) == '0;
  end

  // Every version of the line sits in the one set. The matching ways are
  // cleared in the cycle the tags arrive, so no tag write can land between
  // the read and the clear.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int w = 0; w < Ways; w++) begin
        s1_match[b][w] = tag_line_valid[b][w] && tag_line[b][w].table_id == target_q.table_id &&
            tag_line[b][w].row == target_q.row && tag_line[b][w].line == s1_line_q[b];
      end
      clear_valid[b] = s1_valid_q[b] && s1_match[b] != '0;
      clear_addr[b]  = s1_set_q[b][SetWidth-1:BankWidth];
      clear_ways[b]  = s1_match[b];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= InvalIdle;
      target_q <= '0;
      base_q <= '0;
      lines_q <= '0;
      round_q <= '0;
      granted_q <= '0;
      settle_q <= '0;
      s0_valid_q <= '0;
      s0_line_q <= '0;
      s0_set_q <= '0;
      s1_valid_q <= '0;
      s1_line_q <= '0;
      s1_set_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        s0_valid_q[b] <= lane_need[b] && tag_grant[b];
        s0_line_q[b]  <= line_idx_t'(lane_line[b]);
        s0_set_q[b]   <= lane_set[b];
      end
      s1_valid_q <= s0_valid_q;
      s1_line_q  <= s0_line_q;
      s1_set_q   <= s0_set_q;
      case (state_q)
        InvalIdle: begin
          if (inval_valid) begin
            state_q   <= InvalWalk;
            target_q  <= inval;
            base_q    <= SetWidth'(base_set(inval.table_id, inval.row, SetWidth));
            lines_q   <= table_lines_q[TableIndexWidth'(inval.table_id)];
            round_q   <= '0;
            granted_q <= '0;
          end
        end
        InvalWalk: begin
          if (round_done) begin
            granted_q <= '0;
            round_q   <= round_q + 1'b1;
            if (last_round) begin
              state_q  <= InvalSettle;
              settle_q <= '0;
            end
          end else begin
            granted_q <= granted_q | (lane_need & tag_grant);
          end
        end
        default: begin
          settle_q <= settle_q + 1'b1;
          if (inval_done) state_q <= InvalIdle;
        end
      endcase
    end
  end

  // Each table keeps the most lines that any of its allocated rows has, over
  // every version since reset. A release walks that many lines. The count is
  // taken a cycle after the allocation, and a release accepted before it is
  // seen still marks the allocation's record, so that fill never installs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_lines_q   <= '0;
      install_valid_q <= '0;
      install_table_q <= '0;
      install_lines_q <= '0;
    end else begin
      install_valid_q <= install_valid;
      install_table_q <= install_table;
      install_lines_q <= install_lines;
      for (int p = 0; p < NumPorts; p++) begin
        if (install_valid_q[p] && install_lines_q[p] > table_lines_q[TableIndexWidth'(install_table_q[p])] &&
            !(p == 1 && install_valid_q[0] && install_table_q[0] == install_table_q[1] &&
              install_lines_q[0] > install_lines_q[1])) begin
          table_lines_q[TableIndexWidth'(install_table_q[p])] <= install_lines_q[p];
        end
      end
    end
  end

`ifndef SYNTHESIS
  mrb_cache_inval_known :
  assert property (@(posedge clk) disable iff (!rst_n) inval_valid |-> !$isunknown(inval));
  mrb_cache_inval_clear_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) inval_done |-> s0_valid_q == '0 && s1_valid_q == '0);
  for (genvar b = 0; b < Banks; b++) begin : g_check
    mrb_cache_inval_lane_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_valid[b] |-> lane_set[b][BankWidth-1:0] == BankWidth'(b) && lane_line[b] < MaxRowLines);
  end
  for (genvar p = 0; p < NumPorts; p++) begin : g_install_check
    mrb_cache_inval_install_lines :
    assert property (@(posedge clk) disable iff (!rst_n)
        install_valid_q[p] |-> install_lines_q[p] != '0 && install_lines_q[p] <= line_count_t'(MaxRowLines));
  end
  mrb_cache_inval_geometry :
  assert property (@(posedge clk) Banks > 1 && (Banks & (Banks - 1)) == 0 && Cfg.cache_sets > Banks);
`endif

endmodule

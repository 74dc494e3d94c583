module mrb_optim_engine
  import mrb_pkg::*;
  import mrb_fp_pkg::*;
  import mrb_optim_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbTrainCfg,
    localparam int unsigned GradBlockWidth = $clog2(opt_grad_ring_blocks(Cfg.optim_beats)),
    localparam int unsigned TableAddrWidth = $clog2(Cfg.optim_rows * OptMaxRowBlocks),
    localparam int unsigned OffsetWidth = $clog2(OptBlockBeats),
    localparam int unsigned OutCountWidth = $clog2(2 * MaxRowBeats + 1)
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic                                                            alloc_valid,
    input  opt_ticket_t                                                     alloc_ticket,
    input  logic                                                            alloc_pipe,
    input  row_fmt_e                                                        alloc_fmt,
    input  dim_t                                                            alloc_dim,
    input  logic        [                          31:0]                    alloc_seed,
    input  row_t                                                            alloc_row,
    input  logic        [            Cfg.optim_rows-1:0]                    discard,
    input  logic                                                            factor_valid,
    input  opt_ticket_t                                                     factor_ticket,
    input  fp32_t                                                           factor,
    input  fp32_t                                                           new_state,
    output logic                                                            grad_table_read,
    output logic        [            TableAddrWidth-1:0]                    grad_table_addr,
    input  logic        [            GradBlockWidth-1:0]                    grad_table_rdata,
    output logic                                                            grad_read_enable,
    output logic        [GradBlockWidth+OffsetWidth-1:0]                    grad_read_addr,
    input  data_t                                                           grad_rdata,
    output logic                                                            grad_free_valid,
    output logic        [            GradBlockWidth-1:0]                    grad_free_block,
    output logic        [                  NumPorts-1:0]                    row_read_enable,
    output opt_ticket_t                                                     row_read_ticket,
    output beat_idx_t                                                       row_read_beat,
    output logic                                                            row_read_free,
    input  data_t       [                  NumPorts-1:0]                    row_rdata,
    input  logic        [                  NumPorts-1:0][OutCountWidth-1:0] out_room,
    output logic        [                  NumPorts-1:0]                    out_reserve_valid,
    output beat_count_t                                                     out_reserve_beats,
    output logic        [                  NumPorts-1:0]                    out_push_valid,
    output write_beat_t                                                     out_push,
    output logic        [                  NumPorts-1:0]                    job_push_valid,
    output opt_ticket_t                                                     job_ticket,
    output fp32_t                                                           job_state,
    output logic                                                            consumed_valid,
    output opt_ticket_t                                                     consumed_ticket
);

  localparam int unsigned NumTickets = Cfg.optim_rows;
  localparam int unsigned HalfBits = DataWidth / 2;

  typedef struct packed {
    logic [31:0] seed;
    row_t        row;
  } seed_t;

  typedef struct packed {
    opt_ticket_t ticket;
    logic        pipe;
    row_fmt_e    fmt;
    group_idx_t  group;
    logic        last;
    lane_mask_t  lanes;
    logic        discard;
  } elem_tag_t;

  // a row between its pop and its first group
  typedef struct packed {
    opt_ticket_t  ticket;
    logic         pipe;
    row_fmt_e     fmt;
    dim_t         dim;
    fp32_t        factor;
    group_count_t groups;
    logic         discard;
  } run_t;

  // per ticket
  logic [NumTickets-1:0] pipe_q;
  row_fmt_e fmt_q[NumTickets];
  dim_t dim_q[NumTickets];
  fp32_t factor_q[NumTickets];
  fp32_t state_q[NumTickets];
  seed_t seed_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_q <= '0;
      for (int t = 0; t < NumTickets; t++) begin
        fmt_q[t]       <= FmtFp32;
        dim_q[t]       <= '0;
        factor_q[t]    <= '0;
        state_q[t]     <= '0;
      end
    end else begin
      if (alloc_valid) begin
        pipe_q[alloc_ticket]      <= alloc_pipe;
        fmt_q[alloc_ticket]       <= alloc_fmt;
        dim_q[alloc_ticket]       <= alloc_dim;
      end
      if (factor_valid) begin
        factor_q[factor_ticket] <= factor;
        state_q[factor_ticket]  <= new_state;
      end
    end
  end

  // rows whose factor is known, in the order it became known
  opt_ticket_t queue_head;
  logic queue_valid;
  logic queue_pop;
  beat_count_t row_beats;

  mrb_fifo #(
      .T             (opt_ticket_t),
      .Depth         (NumTickets),
      .PushNeverWaits(1'b1)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (factor_ticket),
      .push_valid(factor_valid),
      .push_ready(),
      .pop_data  (queue_head),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .count     ()
  );

  mrb_ram_1r1w #(
      .Width($bits(seed_t)),
      .Depth(NumTickets)
  ) u_seeds (
      .clk         (clk),
      .read_enable (queue_pop),
      .read_addr   (queue_head),
      .rdata       (seed_rdata),
      .write_enable(alloc_valid),
      .write_addr  (alloc_ticket),
      .wdata       ({alloc_seed, alloc_row})
  );

  // the next row is set up (seed read, then the two halves of the row hash)
  // while the current one issues its groups, so rows follow back to back
  logic setup_valid_q;
  run_t setup_q;
  logic hash_valid_q;
  run_t hash_run_q;
  logic [31:0] hash_seed_q;
  logic [31:0] hash_low_q;
  logic [15:0] hash_high_q;
  logic next_valid_q;
  run_t next_q;
  logic [31:0] next_seed_q;
  logic [31:0] next_hash_q;
  logic run_load;

  // current row
  logic run_valid_q;
  opt_ticket_t ticket_q;
  logic pipe_sel_q;
  row_fmt_e engine_fmt_q;
  dim_t engine_dim_q;
  fp32_t engine_factor_q;
  logic [31:0] seed_q;
  logic [31:0] row_hash_q;
  group_count_t groups_q;
  group_idx_t group_q;
  logic discard_q;

  // a row starts once its output beats are reserved on its port, and a dropped row at once
  assign row_beats = row_data_beats(fmt_q[queue_head], dim_q[queue_head]);
  assign queue_pop = queue_valid && !setup_valid_q && !hash_valid_q && !next_valid_q &&
      (discard[queue_head] || out_room[pipe_q[queue_head]] >= OutCountWidth'(row_beats));
  assign out_reserve_beats = row_beats;
  always_comb begin
    out_reserve_valid = '0;
    out_reserve_valid[pipe_q[queue_head]] = queue_pop && !discard[queue_head];
  end

  // group reads: the block tables, then the rings, then the operands
  logic group_issue;
  logic group_last;
  lane_mask_t group_lanes;
  logic [9:0] group_left;
  beat_idx_t group_row_beat;
  logic grad_block_done;
  logic row_block_done;

  assign group_issue = run_valid_q;
  assign group_last = group_count_t'(group_q) == groups_q - 1'b1;
  assign group_left = engine_dim_q - {group_q, 4'h0};
  assign group_lanes = group_left >= 10'd16 ? '1 : lane_mask_t'(16'h00ff);
  assign consumed_valid = group_issue && group_last;
  assign consumed_ticket = ticket_q;
  assign run_load = next_valid_q && (!run_valid_q || group_last);

  // a 16-bit row beat holds two groups and is read for both
  assign group_row_beat = engine_fmt_q == FmtFp32 ? beat_idx_t'(group_q) :
      beat_idx_t'(group_q[GroupIdxWidth-1:1]);
  assign grad_block_done = group_last || group_q[OffsetWidth-1:0] == '1;
  assign row_block_done = group_last ||
      ((engine_fmt_q == FmtFp32 || group_q[0]) && group_row_beat[OffsetWidth-1:0] == '1);

  assign grad_table_read = group_issue;
  assign grad_table_addr = {ticket_q, group_q[GroupIdxWidth-1:OffsetWidth]};
  assign row_read_ticket = ticket_q;
  assign row_read_beat = group_row_beat;
  assign row_read_free = row_block_done;
  always_comb begin
    row_read_enable = '0;
    row_read_enable[pipe_sel_q] = group_issue;
  end

  logic issue_valid_q;
  elem_tag_t issue_tag_q;
  fp32_t issue_factor_q;
  logic [31:0] issue_seed_q;
  logic [31:0] issue_hash_q;
  logic [OffsetWidth-1:0] issue_offset_q;
  logic issue_free_q;

  assign grad_read_enable = issue_valid_q;
  assign grad_read_addr = {grad_table_rdata, issue_offset_q};
  assign grad_free_valid = issue_valid_q && issue_free_q;
  assign grad_free_block = grad_table_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      issue_free_q  <= 1'b0;
    end else begin
      issue_valid_q <= group_issue;
      issue_free_q  <= group_issue && grad_block_done;
    end
  end

  always_ff @(posedge clk) begin
    issue_tag_q <= '{
        ticket: ticket_q,
        pipe: pipe_sel_q,
        fmt: engine_fmt_q,
        group: group_q,
        last: group_last,
        lanes: group_lanes,
        discard: discard_q
    };
    issue_factor_q <= engine_factor_q;
    issue_seed_q <= seed_q;
    issue_hash_q <= row_hash_q;
    issue_offset_q <= group_q[OffsetWidth-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_valid_q   <= 1'b0;
      setup_q         <= '0;
      hash_valid_q    <= 1'b0;
      hash_run_q      <= '0;
      hash_seed_q     <= '0;
      hash_low_q      <= '0;
      hash_high_q     <= '0;
      next_valid_q    <= 1'b0;
      next_q          <= '0;
      next_seed_q     <= '0;
      next_hash_q     <= '0;
      run_valid_q     <= 1'b0;
      ticket_q        <= '0;
      pipe_sel_q      <= 1'b0;
      engine_fmt_q    <= FmtFp32;
      engine_dim_q    <= '0;
      engine_factor_q <= '0;
      seed_q          <= '0;
      row_hash_q      <= '0;
      groups_q        <= '0;
      group_q         <= '0;
      discard_q       <= 1'b0;
    end else begin
      // setup
      setup_valid_q <= queue_pop;
      if (queue_pop) begin
        setup_q <= '{
            ticket: queue_head,
            pipe: pipe_q[queue_head],
            fmt: fmt_q[queue_head],
            dim: dim_q[queue_head],
            factor: factor_q[queue_head],
            groups: groups_of(dim_q[queue_head]),
            discard: discard[queue_head]
        };
      end

      hash_valid_q <= setup_valid_q;
      if (setup_valid_q) begin
        hash_run_q  <= setup_q;
        hash_seed_q <= seed_rdata.seed;
        hash_low_q  <= 32'(seed_rdata.row[15:0] * RowHashFactor);
        hash_high_q <= 16'(seed_rdata.row[31:16] * RowHashFactor[15:0]);
      end

      if (hash_valid_q) begin
        next_valid_q <= 1'b1;
        next_q       <= hash_run_q;
        next_seed_q  <= hash_seed_q;
        next_hash_q  <= hash_low_q + {hash_high_q, 16'h0};
      end else if (run_load) begin
        next_valid_q <= 1'b0;
      end

      // groups
      if (run_load) begin
        run_valid_q     <= 1'b1;
        ticket_q        <= next_q.ticket;
        pipe_sel_q      <= next_q.pipe;
        engine_fmt_q    <= next_q.fmt;
        engine_dim_q    <= next_q.dim;
        engine_factor_q <= next_q.factor;
        groups_q        <= next_q.groups;
        seed_q          <= next_seed_q;
        row_hash_q      <= next_hash_q;
        group_q         <= '0;
        discard_q       <= next_q.discard;
      end else if (group_issue) begin
        group_q <= group_q + 1'b1;
        if (group_last) run_valid_q <= 1'b0;
      end
    end
  end

  // operands, one group a cycle
  logic in_valid_q;
  elem_tag_t in_tag_q;
  fp32_t in_factor_q;
  logic [31:0] in_seed_q;
  logic [31:0] in_hash_q;
  group_t weights;
  data_t row_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= issue_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    in_tag_q <= issue_tag_q;
    in_factor_q <= issue_factor_q;
    in_seed_q <= issue_seed_q;
    in_hash_q <= issue_hash_q;
  end

  assign row_word = row_rdata[in_tag_q.pipe];

  always_comb begin
    logic [HalfBits-1:0] half;
    half = in_tag_q.group[0] ? row_word[DataWidth-1:HalfBits] : row_word[HalfBits-1:0];
    for (int i = 0; i < GroupLanes; i++) begin
      case (in_tag_q.fmt)
        FmtBf16: weights[i] = bf16_to_fp32(half[16*i+:16]);
        FmtFp16: weights[i] = fp16_to_fp32(half[16*i+:16]);
        default: weights[i] = row_word[32*i+:32];
      endcase
    end
  end

  logic out_valid;
  group_t out_value;
  elem_tag_t out_tag;

  mrb_optim_elem #(
      .tag_t(elem_tag_t)
  ) u_elem (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid_q),
      .in_grad      (grad_rdata),
      .in_weight    (weights),
      .in_factor    (in_factor_q),
      .in_fmt       (in_tag_q.fmt),
      .in_seed      (in_seed_q),
      .in_row_hash  (in_hash_q),
      .in_first_elem(elem_idx_t'({in_tag_q.group, 4'h0})),
      .in_tag       (in_tag_q),
      .out_valid    (out_valid),
      .out_value    (out_value),
      .out_tag      (out_tag)
  );

  // beats: one group of binary32, or two groups of 16-bit elements
  logic [HalfBits-1:0] low_half_q;
  logic [DataBytes/2-1:0] low_strb_q;
  logic [HalfBits-1:0] half_value;
  logic [DataBytes/2-1:0] half_strb;
  logic push;

  always_comb begin
    for (int i = 0; i < GroupLanes; i++) begin
      half_value[16*i+:16] = out_value[i][15:0];
      half_strb[2*i+:2] = {2{out_tag.lanes[i]}};
    end
    out_push = '0;
    out_push.last = out_tag.last;
    if (out_tag.fmt == FmtFp32) begin
      push = out_valid;
      out_push.data = out_value;
      for (int i = 0; i < GroupLanes; i++) out_push.strb[4*i+:4] = {4{out_tag.lanes[i]}};
    end else if (out_tag.group[0]) begin
      push = out_valid;
      out_push.data = {half_value, low_half_q};
      out_push.strb = {half_strb, low_strb_q};
    end else begin
      push = out_valid && out_tag.last;
      out_push.data = {{HalfBits{1'b0}}, half_value};
      out_push.strb = {{(DataBytes / 2) {1'b0}}, half_strb};
    end
    out_push_valid = '0;
    out_push_valid[out_tag.pipe] = push && !out_tag.discard;
    job_push_valid = '0;
    job_push_valid[out_tag.pipe] = push && !out_tag.discard && out_tag.last;
  end

  assign job_ticket = out_tag.ticket;
  assign job_state  = state_q[out_tag.ticket];

  always_ff @(posedge clk) begin
    if (out_valid && !out_tag.group[0]) begin
      low_half_q <= half_value;
      low_strb_q <= half_strb;
    end
  end

`ifndef SYNTHESIS
  mrb_optim_engine_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop && !discard[queue_head] |-> out_room[pipe_q[queue_head]] >= OutCountWidth'(row_beats));
`endif

endmodule

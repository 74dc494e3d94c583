module mrb_fetch_issue
  import mrb_pkg::*;
  import mrb_fetch_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter int unsigned OutEntries = 8,
    localparam int unsigned Slots = Cfg.slots_per_pipe
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              init_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the fetch fields of init are kept by mrb_fetch_slots
    input  slot_init_t        init,
    // verilator lint_on UNUSEDSIGNAL
    input  logic              beat_valid,
    input  logic        [7:0] beat_payload,
    input  data_t             beat_data,
    input  logic              pick_valid,
    input  pick_t             pick,
    output logic              issue_valid,
    output row_req_t          issue,
    input  logic              issue_ready,
    output logic              retire_valid,
    output row_retire_t       retire,
    input  logic              retire_ready,
    output logic        [1:0] output_free,
    output logic              window_return_valid,
    output beat_count_t       window_return_beats,
    output logic              stop_valid,
    output stop_event_t       stop,
    output logic              issued_valid,
    output queue_t            issued_queue,
    output logic              header_valid,
    output bag_ctx_t          header,
    input  logic              header_take
);

  localparam int unsigned SlotIndexWidth = $clog2(Slots);
  localparam int unsigned BankDepth = Cfg.index_chunks / 2;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned WeightPoolBit = 7;
  localparam int unsigned HeaderEntries = 8;

  typedef logic [BankAddrWidth-1:0] bank_addr_t;

  // a row between the range check and the output
  typedef struct packed {
    row_req_t req;
    addr_t    base;
    stride_t  stride;
  } row_stage_t;

  slot_ctx_t                   init_ctx;
  slot_ctx_t                   ctx;
  data_t                       bank_rdata        [2];
  bank_addr_t                  bank_read_addr    [2];
  logic                        beat_bank;
  bank_addr_t                  beat_addr;

  // stage w: word select and range check
  logic                        w_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // the weight entry addresses its bank a stage earlier
  pick_t                       w_pick_q;
  // verilator lint_on UNUSEDSIGNAL
  data_t                       index_line;
  logic        [         63:0] index_value;
  fp32_t                       weight_value;
  logic                        out_of_range;
  logic                        w_retire;
  row_retire_t                 w_retire_data;
  logic                        w_stop;
  err_code_e                   w_error;
  logic                        w_row;
  row_stage_t                  w_stage;

  // stages m1 to m3: row times stride plus base
  logic                        m1_valid_q;
  row_stage_t                  m1_q;
  logic                        m2_valid_q;
  row_req_t                    m2_q;
  addr_t                       m2_base_q;
  logic        [         31:0] m2_low_q;
  logic        [         31:0] m2_high_q;
  logic                        m3_valid_q;
  row_req_t                    m3_q;
  addr_t                       m3_base_q;
  logic        [AddrWidth-1:0] m3_product_q;
  row_req_t                    m3_req;

  // gradient bag headers: the row address of the segment takes the row path's multiplier
  logic                        h1_valid_q;
  row_stage_t                  h1_q;
  logic                        h2_valid_q;
  row_stage_t                  h2_q;
  row_stage_t                  h_stage;
  logic                        m1_header_q;
  logic                        m2_header_q;
  logic                        m3_header_q;
  logic                        header_ctx_ready;
  logic                        header_addr_ready;
  logic                        header_ctx_valid;
  bag_ctx_t                    header_ctx;
  addr_t                       header_addr;

  // output queue
  logic                        out_push_ready;
  logic                        out_valid;
  row_req_t                    out_req;
  logic                        move;
  logic                        retire_push_ready;
  logic                        retire_pop;

  // slot context
  always_comb begin
    init_ctx.base = init.desc.base;
    init_ctx.table_rows = init.desc.rows;
    init_ctx.stride = init.desc.stride;
    init_ctx.fmt = init.desc.fmt;
    init_ctx.dim = init.desc.dim;
    init_ctx.beats = row_data_beats(init.desc.fmt, init.desc.dim);
    init_ctx.version = init.version;
    init_ctx.table_id = init.table_id;
    init_ctx.oor = init.oor;
    init_ctx.idx64 = init.idx64;
    init_ctx.direct = init.grad;
    init_ctx.queue_id = init.queue_id;
    init_ctx.job = init.job;
    init_ctx.bag = init.bag;
  end

  mrb_ram_1r1w #(
      .Width($bits(slot_ctx_t)),
      .Depth(Slots)
  ) u_context (
      .clk         (clk),
      .read_enable (pick_valid),
      .read_addr   (pick.slot[SlotIndexWidth-1:0]),
      .rdata       (ctx),
      .write_enable(init_valid),
      .write_addr  (init.slot[SlotIndexWidth-1:0]),
      .wdata       (init_ctx)
  );

  // index words in bank 0 and weights in bank 1, each addressed by its pool's chunk
  assign beat_bank = beat_payload[WeightPoolBit];
  assign beat_addr = bank_addr_t'(beat_payload[BankAddrWidth-1:0]);
  assign bank_read_addr[0] = bank_addr_t'(pick.index_chunk);
  assign bank_read_addr[1] = bank_addr_t'(pick.weight_chunk);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    mrb_ram_1r1w #(
        .Width(DataWidth),
        .Depth(BankDepth)
    ) u_chunks (
        .clk         (clk),
        .read_enable (pick_valid),
        .read_addr   (bank_read_addr[b]),
        .rdata       (bank_rdata[b]),
        .write_enable(beat_valid && beat_bank == 1'(b)),
        .write_addr  (beat_addr),
        .wdata       (beat_data)
    );
  end

  // word select
  always_comb begin
    logic [63:0] word;
    index_line = bank_rdata[0];
    word = index_line[w_pick_q.index_word[3:1]*64+:64];
    if (ctx.idx64) begin
      index_value = word;
    end else if (w_pick_q.index_word[0]) begin
      index_value = {{32{word[63]}}, word[63:32]};
    end else begin
      index_value = {{32{word[31]}}, word[31:0]};
    end
    weight_value = w_pick_q.wsum ? bank_rdata[1][w_pick_q.weight_word*32+:32] : WeightOne;
    out_of_range = !ctx.direct && (index_value[63] || index_value[62:32] != '0 ||
        index_value[31:0] >= ctx.table_rows);
  end

  // retire, stop or pass on
  always_comb begin
    w_retire = 1'b0;
    w_stop = 1'b0;
    w_error = ErrNone;
    w_retire_data.slot = w_pick_q.slot;
    w_retire_data.seq = w_pick_q.seq;
    w_retire_data.count = row_count_t'(1);
    w_retire_data.kind = RetirePoison;
    if (w_pick_q.poison_run || w_pick_q.skip_run) begin
      w_retire = 1'b1;
      w_retire_data.count = w_pick_q.run_count;
      if (w_pick_q.skip_run) w_retire_data.kind = RetireSkip;
    end else if (w_pick_q.index_error) begin
      w_retire = 1'b1;
      w_stop   = 1'b1;
      w_error  = ErrIndexRead;
    end else if (w_pick_q.weight_error) begin
      w_retire = 1'b1;
      w_stop   = 1'b1;
      w_error  = ErrWeightRead;
    end else if (out_of_range) begin
      w_retire = 1'b1;
      case (ctx.oor)
        OorZero: w_retire_data.kind = RetireZero;
        OorSkip: w_retire_data.kind = RetireSkip;
        default: begin
          w_stop  = 1'b1;
          w_error = ErrIndexRange;
        end
      endcase
    end
    w_row = w_valid_q && !w_retire;

    w_stage.req.slot = w_pick_q.slot;
    w_stage.req.seq = w_pick_q.seq;
    w_stage.req.table_id = ctx.table_id;
    w_stage.req.version = ctx.version;
    w_stage.req.row = index_value[31:0];
    w_stage.req.addr = '0;
    w_stage.req.fmt = ctx.fmt;
    w_stage.req.dim = ctx.dim;
    w_stage.req.beats = ctx.beats;
    w_stage.req.weight = weight_value;
    w_stage.req.reserved = w_pick_q.reserved;
    w_stage.req.epoch = 1'b0;
    w_stage.req.direct = ctx.direct;
    w_stage.base = ctx.base;
    w_stage.stride = ctx.stride;
  end

  always_comb begin
    h_stage = '0;
    h_stage.req.slot = init.slot;
    h_stage.req.row = init.header.grad_row;
    h_stage.base = init.row_base;
    h_stage.stride = init.row_stride;
  end

  mrb_fifo #(
      .T             (bag_ctx_t),
      .Depth         (HeaderEntries),
      .PushNeverWaits(1'b1)
  ) u_header_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (init.header),
      .push_valid(init_valid && init.grad),
      .push_ready(header_ctx_ready),
      .pop_data  (header_ctx),
      .pop_valid (header_ctx_valid),
      .pop_ready (header_take),
      .count     ()
  );

  mrb_fifo #(
      .T             (addr_t),
      .Depth         (HeaderEntries),
      .PushNeverWaits(1'b1)
  ) u_header_addr (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (m3_req.addr),
      .push_valid(m3_valid_q && m3_header_q),
      .push_ready(header_addr_ready),
      .pop_data  (header_addr),
      .pop_valid (header_valid),
      .pop_ready (header_take),
      .count     ()
  );

  always_comb begin
    header = header_ctx;
    header.target_addr = header_addr;
  end

  mrb_fifo #(
      .T             (row_retire_t),
      .Depth         (OutEntries),
      .PushNeverWaits(1'b1)
  ) u_retire_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (w_retire_data),
      .push_valid(w_valid_q && w_retire),
      .push_ready(retire_push_ready),
      .pop_data  (retire),
      .pop_valid (retire_valid),
      .pop_ready (retire_ready),
      .count     ()
  );

  assign retire_pop = retire_valid && retire_ready;

  always_comb begin
    m3_req = m3_q;
    m3_req.addr = m3_base_q + m3_product_q;
  end

  // Rows of a parked slot leave in turn with the others and are held by the lock check, because
  // rows kept here would fill the queue and stop every pick of the pipe.
  mrb_fifo #(
      .T             (row_req_t),
      .Depth         (OutEntries),
      .PushNeverWaits(1'b1)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (m3_req),
      .push_valid(m3_valid_q && !m3_header_q),
      .push_ready(out_push_ready),
      .pop_data  (out_req),
      .pop_valid (out_valid),
      .pop_ready (move),
      .count     ()
  );

  assign move = out_valid && (!issue_valid || issue_ready);
  assign output_free = 2'(move) + 2'(retire_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_pick_q <= '0;
      h1_valid_q <= 1'b0;
      h1_q <= '0;
      h2_valid_q <= 1'b0;
      h2_q <= '0;
      m1_header_q <= 1'b0;
      m2_header_q <= 1'b0;
      m3_header_q <= 1'b0;
      m1_valid_q <= 1'b0;
      m1_q <= '0;
      m2_valid_q <= 1'b0;
      m2_q <= '0;
      m2_base_q <= '0;
      m2_low_q <= '0;
      m2_high_q <= '0;
      m3_valid_q <= 1'b0;
      m3_q <= '0;
      m3_base_q <= '0;
      m3_product_q <= '0;
      issue_valid <= 1'b0;
      issue <= '0;
      window_return_valid <= 1'b0;
      window_return_beats <= '0;
      stop_valid <= 1'b0;
      stop <= '0;
      issued_valid <= 1'b0;
      issued_queue <= '0;
    end else begin
      w_valid_q <= pick_valid;
      if (pick_valid) w_pick_q <= pick;

      // events from the check
      window_return_valid <= w_valid_q && w_retire && w_pick_q.reserved;
      window_return_beats <= ctx.beats;
      stop_valid <= w_valid_q && w_stop;
      stop.queue_id <= ctx.queue_id;
      stop.job <= ctx.job;
      stop.bag <= ctx.bag;
      stop.error <= w_error;
      issued_valid <= w_valid_q && w_pick_q.last;
      issued_queue <= ctx.queue_id;

      // header delay, to the cycle that the slot unit kept free
      h1_valid_q <= init_valid && init.grad;
      if (init_valid && init.grad) h1_q <= h_stage;
      h2_valid_q <= h1_valid_q;
      if (h1_valid_q) h2_q <= h1_q;

      // address
      m1_valid_q  <= w_row || h2_valid_q;
      m1_header_q <= h2_valid_q;
      if (h2_valid_q) m1_q <= h2_q;
      else if (w_row) m1_q <= w_stage;
      m2_valid_q  <= m1_valid_q;
      m2_header_q <= m1_header_q;
      m3_header_q <= m2_header_q;
      if (m1_valid_q) begin
        m2_q <= m1_q.req;
        m2_base_q <= m1_q.base;
        m2_low_q <= m1_q.req.row[15:0] * m1_q.stride;
        m2_high_q <= m1_q.req.row[31:16] * m1_q.stride;
      end
      m3_valid_q <= m2_valid_q;
      if (m2_valid_q) begin
        m3_q <= m2_q;
        m3_base_q <= m2_base_q;
        m3_product_q <= {m2_high_q, 16'h0000} + AddrWidth'(m2_low_q);
      end

      if (move) begin
        issue_valid <= 1'b1;
        issue <= out_req;
      end else if (issue_ready) begin
        issue_valid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  mrb_fetch_issue_valid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && !issue_ready |=> issue_valid && $stable(
      issue
  ));
  mrb_fetch_issue_out_space :
  assert property (@(posedge clk) disable iff (!rst_n) m3_valid_q && !m3_header_q |-> out_push_ready);
  mrb_fetch_issue_header_slot :
  assert property (@(posedge clk) disable iff (!rst_n) h2_valid_q |-> !w_row);
  mrb_fetch_issue_header_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      (init_valid && init.grad |-> header_ctx_ready) and
      (m3_valid_q && m3_header_q |-> header_addr_ready));
  mrb_fetch_issue_header_pair :
  assert property (@(posedge clk) disable iff (!rst_n) header_valid |-> header_ctx_valid);
  mrb_fetch_issue_retire_space :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid_q && w_retire |-> retire_push_ready);
  mrb_fetch_issue_retire_count :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> retire.count != '0);
  mrb_fetch_issue_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> issue.beats != '0);
`endif

endmodule

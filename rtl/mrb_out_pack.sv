module mrb_out_pack
  import mrb_pkg::*;
#(
    parameter bit Train = 1'b0,
    parameter type packet_t = logic,
    parameter type stream_req_t = mrb_pkg::stream_req_t,
    parameter type stream_rsp_t = mrb_pkg::stream_rsp_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       order_valid,
    input  packet_t                    order,
    output logic                       order_pop,
    input  logic        [NumPorts-1:0] acc_valid,
    input  acc_beat_t   [NumPorts-1:0] acc,
    output logic        [NumPorts-1:0] acc_ready,
    output stream_req_t                stream_req,
    input  stream_rsp_t                stream_rsp,
    output logic        [NumPorts-1:0] slot_free_valid,
    output slot_free_t  [NumPorts-1:0] slot_free,
    output logic        [NumPorts-1:0] count_release_valid,
    output count_idx_t  [NumPorts-1:0] count_release_idx,
    output logic                       job_done_valid,
    output job_done_t                  job_done,
    output logic                       stream_beat_event,
    output logic                       target_read,
    output logic        [ SlotWidth:0] target_entry,
    input  addr_t                      target_addr,
    output logic        [NumPorts-1:0] vec_run_valid,
    output write_run_t  [NumPorts-1:0] vec_run,
    input  logic        [NumPorts-1:0] vec_run_ready,
    output logic        [NumPorts-1:0] vec_beat_valid,
    output write_beat_t [NumPorts-1:0] vec_beat,
    input  logic        [NumPorts-1:0] vec_beat_ready,
    input  logic        [NumPorts-1:0] vec_done_valid,
    input  write_done_t [NumPorts-1:0] vec_done,
    output logic        [NumPorts-1:0] written_valid,
    output queue_t      [NumPorts-1:0] written_queue,
    output logic        [NumPorts-1:0] written_job,
    output bag_idx_t    [NumPorts-1:0] written_bag,
    output logic        [NumPorts-1:0] written_error,
    output logic                       grad_valid,
    output grad_vec_t                  grad,
    input  logic                       grad_ready,
    output logic                       grad_beat_valid,
    output acc_beat_t                  grad_beat,
    input  logic                       grad_beat_ready
);

  localparam int unsigned Lanes = 16;
  localparam int unsigned HalfBits = DataWidth / 2;
  localparam int unsigned OutDepth = 6;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam fp32_t One = 32'h3f80_0000;
  localparam int unsigned Tags = 64;
  localparam int unsigned TagIndexWidth = $clog2(Tags);

  typedef logic [6:0] keep_count_t;
  typedef logic [TagIndexWidth-1:0] tag_index_t;

  typedef struct packed {
    logic        valid;
    logic        last;
    logic        odd;
    logic [4:0]  lanes;
    out_fmt_e    out_fmt;
    queue_t      queue_id;
    bag_idx_t    bag;
    logic        error;
    logic        pipe;
    slot_t       slot;
    count_idx_t  count_idx;
    logic        job;
    beat_count_t beats;
    addr_t       addr;
  } meta_t;

  typedef struct packed {
    data_t        data;
    keep_count_t  keep;
    logic         last;
    queue_t       queue_id;
    stream_user_t user;
    logic         pipe;
    slot_t        slot;
    count_idx_t   count_idx;
    logic         job;
    beat_count_t  beats;
    addr_t        addr;
  } out_beat_t;

  // vector write in flight, by port and tag
  typedef struct packed {
    queue_t   queue_id;
    logic     job;
    bag_idx_t bag;
  } tag_entry_t;

  meta_t                                 meta_q       [FpMulStages];
  logic        [              4:0]       beat_q;
  logic                                  take;
  acc_beat_t                             taken;
  dim_t                                  left;
  logic        [             11:0]       vector_bytes;
  logic        [        Lanes-1:0][31:0] product;
  fp32_t                                 factor;
  meta_t                                 meta_out;
  logic                                  half_valid_q;
  logic        [     HalfBits-1:0]       half_q;
  keep_count_t                           half_keep_q;
  logic                                  record_push;
  logic                                  vector_push;
  out_beat_t                             vector_beat;
  out_beat_t                             record_beat;
  out_beat_t                             push_beat;
  logic                                  out_valid;
  out_beat_t                             out_beat;
  logic        [OutCountWidth-1:0]       out_count;
  logic        [OutCountWidth-1:0]       in_flight;
  logic                                  pop;
  logic                                  sink_ready;
  strb_t                                 out_strb;
  logic        [     HalfBits-1:0]       converted;
  data_t                                 wide;

  // gradient hand-off
  logic                                  grad_order;
  logic                                  grad_sent_q;
  logic                                  grad_last;
  logic                                  vector_freed;

  // vector writes
  logic                                  run_sent_q;
  tag_index_t                            next_tag_q   [   NumPorts];
  logic        [         Tags-1:0]       tag_busy_q   [   NumPorts];
  tag_entry_t  [         Tags-1:0]       tag_table_q  [   NumPorts];

  // accept accumulator beats while the output buffer has room for them
  always_comb begin
    in_flight = '0;
    for (int stage = 0; stage < FpMulStages; stage++) begin
      in_flight = in_flight + OutCountWidth'(meta_q[stage].valid);
    end
  end

  assign grad_order = Train && order_valid && order.grad;
  assign take = order_valid && !order.record && !order.grad && acc_valid[order.pipe] &&
      32'(out_count) + 32'(in_flight) < OutDepth;
  assign taken = acc[order.pipe];
  assign left = order.dim - {beat_q, 4'b0000};
  assign factor = order.mean ? order.scale : One;
  assign vector_bytes = order.out_fmt == OutFp32 ? {order.dim, 2'b00} : {1'b0, order.dim, 1'b0};

  always_comb begin
    acc_ready = '0;
    if (grad_order) begin
      acc_ready[order.pipe] = grad_sent_q && grad_beat_ready;
    end else begin
      acc_ready[order.pipe] = order_valid && !order.record &&
          32'(out_count) + 32'(in_flight) < OutDepth;
    end
  end

  // a record waits until the vectors ahead of it are in the buffer
  assign record_push = order_valid && order.record && in_flight == '0 && !half_valid_q &&
      32'(out_count) < OutDepth;
  assign grad_last = grad_beat_valid && grad_beat_ready && grad_beat.last;
  assign order_pop = record_push || (take && taken.last) || grad_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      for (int stage = 0; stage < FpMulStages; stage++) meta_q[stage] <= '0;
    end else begin
      if (take) beat_q <= taken.last ? '0 : beat_q + 1'b1;
      meta_q[0].valid     <= take;
      meta_q[0].last      <= taken.last;
      meta_q[0].odd       <= beat_q[0];
      meta_q[0].lanes     <= left >= dim_t'(Lanes) ? 5'(Lanes) : 5'(left);
      meta_q[0].out_fmt   <= order.out_fmt;
      meta_q[0].queue_id  <= order.queue_id;
      meta_q[0].bag       <= order.bag;
      meta_q[0].error     <= order.error;
      meta_q[0].pipe      <= order.pipe;
      meta_q[0].slot      <= order.slot;
      meta_q[0].count_idx <= order.count_idx;
      meta_q[0].job       <= order.job;
      meta_q[0].beats     <= beat_count_t'((vector_bytes + 12'(DataBytes - 1)) >> 6);
      meta_q[0].addr      <= '0;
      for (int stage = 1; stage < FpMulStages; stage++) meta_q[stage] <= meta_q[stage-1];
      meta_q[1].addr <= target_addr;
    end
  end

  // the target address leaves its RAM a cycle after the take
  assign target_read  = Train && take;
  assign target_entry = {order.pipe, order.slot};

  // MEAN scale, one multiplier per lane
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    mrb_fp_mul u_mul (
        .clk    (clk),
        .enable (1'b1),
        .a      (taken.data[32*lane+:32]),
        .b      (factor),
        .product(product[lane])
    );
  end

  assign meta_out = meta_q[FpMulStages-1];

  // convert and pack, two accumulator beats to a stream beat for 16-bit output
  always_comb begin
    converted = '0;
    wide = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (5'(lane) < meta_out.lanes) begin
        wide[32*lane+:32] = product[lane];
        if (meta_out.out_fmt == OutBf16) begin
          converted[16*lane+:16] = mrb_fp_pkg::fp32_to_bf16(product[lane]);
        end else begin
          converted[16*lane+:16] = mrb_fp_pkg::fp32_to_fp16(product[lane]);
        end
      end
    end

    vector_beat = '0;
    vector_beat.last = meta_out.last;
    vector_beat.queue_id = meta_out.queue_id;
    vector_beat.user.kind = KindVector;
    vector_beat.user.error = meta_out.error;
    vector_beat.user.bag = meta_out.bag;
    vector_beat.pipe = meta_out.pipe;
    vector_beat.slot = meta_out.slot;
    vector_beat.count_idx = meta_out.count_idx;
    vector_beat.job = meta_out.job;
    vector_beat.beats = meta_out.beats;
    vector_beat.addr = meta_out.addr;
    if (meta_out.out_fmt == OutFp32) begin
      vector_beat.data = wide;
      vector_beat.keep = keep_count_t'({meta_out.lanes, 2'b00});
      vector_push = meta_out.valid;
    end else if (meta_out.odd) begin
      vector_beat.data = {converted, half_q};
      vector_beat.keep = half_keep_q + keep_count_t'({meta_out.lanes, 1'b0});
      vector_push = meta_out.valid;
    end else begin
      vector_beat.data = {{HalfBits{1'b0}}, converted};
      vector_beat.keep = keep_count_t'({meta_out.lanes, 1'b0});
      vector_push = meta_out.valid && meta_out.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid_q <= 1'b0;
    end else if (meta_out.valid && meta_out.out_fmt != OutFp32) begin
      half_valid_q <= !meta_out.odd && !meta_out.last;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_out.valid && !meta_out.odd) begin
      half_q      <= converted;
      half_keep_q <= keep_count_t'({meta_out.lanes, 1'b0});
    end
  end

  always_comb begin
    record_beat = '0;
    record_beat.data = cpl_record_encode(order.cpl);
    record_beat.keep = keep_count_t'(DataBytes);
    record_beat.last = 1'b1;
    record_beat.queue_id = order.queue_id;
    record_beat.user.kind = KindRecord;
    record_beat.user.error = order.cpl.error != ErrNone;
    push_beat = record_push ? record_beat : vector_beat;
  end

  mrb_fifo #(
      .T             (out_beat_t),
      .Depth         (OutDepth),
      .PushNeverWaits(1'b1)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (push_beat),
      .push_valid(record_push || vector_push),
      .push_ready(),
      .pop_data  (out_beat),
      .pop_valid (out_valid),
      .pop_ready (sink_ready),
      .count     (out_count)
  );

  always_comb begin
    for (int index = 0; index < DataBytes; index++) begin
      out_strb[index] = keep_count_t'(index) < out_beat.keep;
    end
  end

  // stream sink of the inference variant
  always_comb begin
    stream_req = '0;
    if (!Train) begin
      stream_req.tvalid = out_valid;
      stream_req.tdata  = out_beat.data;
      stream_req.tkeep  = out_strb;
      stream_req.tlast  = out_beat.last;
      stream_req.tid    = out_beat.queue_id;
      stream_req.tuser  = out_beat.user;
    end
  end

  // write sink of the training variant: the vector's run, then its beats
  always_comb begin
    vec_run_valid  = '0;
    vec_run        = '0;
    vec_beat_valid = '0;
    vec_beat       = '0;
    for (int port = 0; port < NumPorts; port++) begin
      vec_run[port].addr  = {out_beat.addr[AddrWidth-1:6], 6'b000000};
      vec_run[port].beats = out_beat.beats;
      vec_run[port].tag   = write_tag_t'(next_tag_q[port]);
      vec_beat[port].data = out_beat.data;
      vec_beat[port].strb = out_strb;
      vec_beat[port].last = out_beat.last;
    end
    if (Train && out_valid) begin
      vec_run_valid[out_beat.pipe] = !run_sent_q &&
          !tag_busy_q[out_beat.pipe][next_tag_q[out_beat.pipe]];
      vec_beat_valid[out_beat.pipe] = run_sent_q;
    end
  end

  assign sink_ready = Train ? run_sent_q && vec_beat_ready[out_beat.pipe] : stream_rsp.tready;
  assign pop = out_valid && sink_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_sent_q <= 1'b0;
      for (int port = 0; port < NumPorts; port++) begin
        next_tag_q[port] <= '0;
        tag_busy_q[port] <= '0;
      end
    end else if (Train) begin
      if (pop && out_beat.last) begin
        run_sent_q <= 1'b0;
      end else if (vec_run_valid[out_beat.pipe] && vec_run_ready[out_beat.pipe]) begin
        run_sent_q <= 1'b1;
      end
      for (int port = 0; port < NumPorts; port++) begin
        if (vec_done_valid[port]) tag_busy_q[port][tag_index_t'(vec_done[port].tag)] <= 1'b0;
        if (vec_run_valid[port] && vec_run_ready[port]) begin
          tag_busy_q[port][next_tag_q[port]] <= 1'b1;
          next_tag_q[port] <= next_tag_q[port] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (vec_run_valid[port] && vec_run_ready[port]) begin
        tag_table_q[port][next_tag_q[port]] <= '{
            queue_id: out_beat.queue_id,
            job: out_beat.job,
            bag: out_beat.user.bag
        };
      end
    end
  end

  // finished vector writes, by the job they belong to
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid <= '0;
      written_queue <= '0;
      written_job   <= '0;
      written_bag   <= '0;
      written_error <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        tag_entry_t entry;
        entry = tag_table_q[port][tag_index_t'(vec_done[port].tag)];
        written_valid[port] <= Train && vec_done_valid[port];
        written_queue[port] <= entry.queue_id;
        written_job[port]   <= entry.job;
        written_bag[port]   <= entry.bag;
        written_error[port] <= vec_done[port].error;
      end
    end
  end

  // gradient header, then the accumulator beats straight through
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grad_sent_q <= 1'b0;
    end else if (grad_last) begin
      grad_sent_q <= 1'b0;
    end else if (grad_valid && grad_ready) begin
      grad_sent_q <= 1'b1;
    end
  end

  assign grad_valid = grad_order && !grad_sent_q;
  assign grad = '{pipe: order.pipe, slot: order.slot, error: order.error};
  assign grad_beat_valid = grad_order && grad_sent_q && acc_valid[order.pipe];
  assign grad_beat = acc[order.pipe];

  // events of accepted beats; a gradient slot takes the other lane when a vector frees one
  assign vector_freed = pop && out_beat.last && out_beat.user.kind == KindVector;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_valid     <= '0;
      slot_free           <= '0;
      count_release_valid <= '0;
      count_release_idx   <= '0;
      job_done_valid      <= 1'b0;
      job_done            <= '0;
      stream_beat_event   <= 1'b0;
    end else begin
      slot_free_valid     <= '0;
      count_release_valid <= '0;
      job_done_valid      <= 1'b0;
      stream_beat_event   <= pop && !Train;
      if (vector_freed) begin
        slot_free_valid[out_beat.pipe]     <= 1'b1;
        slot_free[out_beat.pipe].pipe      <= out_beat.pipe;
        slot_free[out_beat.pipe].slot      <= out_beat.slot;
        slot_free[out_beat.pipe].queue_id  <= out_beat.queue_id;
        count_release_valid[out_beat.pipe] <= 1'b1;
        count_release_idx[out_beat.pipe]   <= out_beat.count_idx;
      end
      if (grad_last) begin
        logic lane;
        lane = vector_freed ? !out_beat.pipe : order.pipe;
        slot_free_valid[lane]    <= 1'b1;
        slot_free[lane].pipe     <= order.pipe;
        slot_free[lane].slot     <= order.slot;
        slot_free[lane].queue_id <= order.queue_id;
      end
      if (pop && out_beat.user.kind == KindRecord) begin
        job_done_valid         <= 1'b1;
        job_done.queue_id      <= out_beat.queue_id;
        job_done.error         <= err_code_e'(out_beat.data[39:32]);
        job_done.first_bad_bag <= out_beat.data[127:96];
        job_done.tag           <= out_beat.data[31:0];
      end
    end
  end

`ifndef SYNTHESIS
  mrb_out_pack_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(record_push && meta_out.valid));
  mrb_out_pack_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_req.tvalid && !stream_rsp.tready |=> stream_req.tvalid && $stable(
      stream_req
  ));
  mrb_out_pack_acc_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> taken.last == (order.dim <= dim_t'({6'(beat_q) + 6'd1, 4'b0000})));
  if (Train) begin : g_write_checks
    mrb_out_pack_no_record :
    assert property (@(posedge clk) disable iff (!rst_n) !record_push);
    mrb_out_pack_run_beats :
    assert property (@(posedge clk) disable iff (!rst_n) vector_freed |-> out_beat.beats != '0);
    mrb_out_pack_done_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        vec_done_valid[0] |-> tag_busy_q[0][tag_index_t'(vec_done[0].tag)]);
  end
  mrb_out_pack_grad_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      grad_valid && !grad_ready |=> grad_valid && $stable(
      grad
  ));
`endif

endmodule

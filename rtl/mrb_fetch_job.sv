module mrb_fetch_job
  import mrb_pkg::*;
  import mrb_fetch_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter bit Train = 1'b0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  queue_cfg_t      [MaxQueues-1:0] queue_cfg,
    input  ring_idx_t       [MaxQueues-1:0] queue_consumer,
    input  logic            [MaxQueues-1:0] job_pending,
    output logic                            job_take_valid,
    output queue_t                          job_take_queue,
    output logic            [MaxQueues-1:0] offer_valid,
    output bag_offer_t      [MaxQueues-1:0] offer,
    input  logic                            grant_valid,
    input  dispatch_grant_t                 grant,
    output logic                            grant_ready,
    output table_t                          snap_table,
    input  tbl_snapshot_t                   snap,
    input  logic                            snap_usable,
    output logic                            snap_take,
    output logic                            bag_valid,
    output bag_ctx_t                        bag,
    output logic                            job_end_valid,
    output job_end_t                        job_end,
    input  logic                            job_end_ready,
    input  logic            [MaxQueues-1:0] job_end_room,
    output logic            [ NumPorts-1:0] req_valid,
    output aux_req_t        [ NumPorts-1:0] req,
    input  logic            [ NumPorts-1:0] req_take,
    input  logic            [ NumPorts-1:0] beat_valid,
    input  aux_beat_t       [ NumPorts-1:0] beat,
    output logic                            start_valid,
    output queue_t                          start_queue,
    output addr_t                           start_offsets_addr,
    output addr_t                           start_indices_addr,
    output addr_t                           start_weights_addr,
    output logic                            start_off64,
    output logic                            start_idx64,
    output bag_count_t                      start_num_bags,
    output logic                            start_grad,
    output addr_t                           start_rows_addr,
    output addr_t                           start_state_addr,
    output logic            [MaxQueues-1:0] stopped,
    output logic                            take_valid,
    output queue_t                          take_queue,
    input  logic            [MaxQueues-1:0] offer_present,
    input  row_count_t      [MaxQueues-1:0] offer_rows,
    input  bag_idx_t        [MaxQueues-1:0] offer_bag,
    input  addr_t           [MaxQueues-1:0] offer_index_addr,
    input  addr_t           [MaxQueues-1:0] offer_weight_addr,
    input  row_t            [MaxQueues-1:0] offer_row,
    input  logic            [MaxQueues-1:0] offer_row_bad,
    input  addr_t           [MaxQueues-1:0] offer_state_addr,
    input  logic            [MaxQueues-1:0] bags_busy,
    input  logic                            former_error_valid,
    input  queue_t                          former_error_queue,
    input  bag_idx_t                        former_error_bag,
    input  err_code_e                       former_error_code,
    output logic            [ NumPorts-1:0] init_valid,
    output slot_init_t                      init,
    input  logic            [ NumPorts-1:0] stop_valid,
    input  stop_event_t     [ NumPorts-1:0] stop,
    input  logic            [ NumPorts-1:0] issued_valid,
    input  queue_t          [ NumPorts-1:0] issued_queue,
    input  logic                            header_busy,
    input  logic                            header_sent_valid,
    input  queue_t                          header_sent_queue
);

  localparam int unsigned NumQueues = Cfg.num_queues;
  localparam int unsigned QueueIndexWidth = NumQueues > 1 ? $clog2(NumQueues) : 1;
  localparam int unsigned InIssueWidth = 9;
  localparam int unsigned StopSources = NumPorts + 2;
  localparam int unsigned HeaderCountWidth = 4;
  localparam int unsigned OfferWidth = $bits(bag_offer_t);
  localparam int unsigned CountUsedWidth = $clog2(Cfg.count_entries);
  // the scheduler's cost of a gradient segment saturates
  localparam logic [OfferWidth-1:0] OfferRowsMax = '1;

  typedef enum logic [2:0] {
    JobIdle  = 3'd0,
    JobLoad  = 3'd1,
    JobCheck = 3'd2,
    JobRun   = 3'd3,
    JobEnd   = 3'd4
  } job_state_e;

  typedef logic [QueueIndexWidth-1:0] queue_index_t;
  typedef logic [InIssueWidth-1:0] in_issue_t;
  typedef logic [HeaderCountWidth-1:0] header_count_t;

  // queue and offer fields a bag takes at its grant
  typedef struct packed {
    logic        first;
    job_id_t     job;
    logic        grad;
    logic        idx64;
    pool_mode_e  pool;
    order_e      order;
    oor_policy_e oor;
    out_fmt_e    out_fmt;
    table_t      table_id;
    dim_t        dim;
    row_fmt_e    fmt;
    logic [5:0]  unit_count;
    addr_t       target;
    optimizer_e  optimizer;
    fp32_t       learning_rate;
    fp32_t       epsilon;
    logic [31:0] seed;
    addr_t       grads_addr;
    bag_idx_t    bag;
    row_count_t  rows;
    addr_t       index_addr;
    addr_t       weight_addr;
    row_t        row;
    logic        row_bad;
    addr_t       state_addr;
  } bag_fields_t;

  // per-queue job
  job_state_e      [  NumQueues-1:0]       state_q;
  job_id_t         [  NumQueues-1:0]       job_id_q;
  ring_idx_t       [  NumQueues-1:0]       ring_index_q;
  job_op_e         [  NumQueues-1:0]       op_q;
  pool_mode_e      [  NumQueues-1:0]       pool_q;
  order_e          [  NumQueues-1:0]       order_q;
  oor_policy_e     [  NumQueues-1:0]       oor_q;
  logic            [  NumQueues-1:0]       idx64_q;
  logic            [  NumQueues-1:0]       off64_q;
  out_fmt_e        [  NumQueues-1:0]       out_fmt_q;
  table_t          [  NumQueues-1:0]       table_q;
  bag_count_t      [  NumQueues-1:0]       num_bags_q;
  logic            [  NumQueues-1:0][31:0] tag_q;
  addr_t           [  NumQueues-1:0]       offsets_addr_q;
  addr_t           [  NumQueues-1:0]       indices_addr_q;
  addr_t           [  NumQueues-1:0]       weights_addr_q;
  addr_t           [  NumQueues-1:0]       output_addr_q;
  logic            [  NumQueues-1:0]       desc_error_q;
  logic            [  NumQueues-1:0]       desc_bad_q;

  // per-queue gradient job fields
  optimizer_e      [  NumQueues-1:0]       optimizer_q;
  fp32_t           [  NumQueues-1:0]       learning_rate_q;
  fp32_t           [  NumQueues-1:0]       epsilon_q;
  logic            [  NumQueues-1:0][31:0] seed_q;
  addr_t           [  NumQueues-1:0]       grads_addr_q;
  addr_t           [  NumQueues-1:0]       rows_addr_q;
  addr_t           [  NumQueues-1:0]       state_addr_q;

  // per-queue dispatch progress
  bag_count_t      [  NumQueues-1:0]       dispatched_q;
  in_issue_t       [  NumQueues-1:0]       in_issue_q;
  logic            [  NumQueues-1:0]       stopped_q;
  err_code_e       [  NumQueues-1:0]       error_q;
  logic            [  NumQueues-1:0][31:0] first_bad_q;
  version_t        [  NumQueues-1:0]       version_q;
  dim_t            [  NumQueues-1:0]       dim_q;
  row_fmt_e        [  NumQueues-1:0]       fmt_q;
  header_count_t   [  NumQueues-1:0]       headers_q;
  addr_t           [  NumQueues-1:0]       target_q;
  logic            [  NumQueues-1:0][ 5:0] units_q;

  // dispatch check stage
  logic                                    d1_valid_q;
  dispatch_grant_t                         d1_grant_q;
  logic            [  NumQueues-1:0]       d1_hot_q;
  bag_fields_t                             d1_fields_q;
  tbl_desc_t                               d1_desc;
  version_t                                d1_version;
  count_idx_t                              d1_count_idx;
  logic                                    d1_first;
  logic                                    d1_grad;
  logic                                    d1_wide;
  logic            [            5:0]       d1_desc_units;
  logic                                    d1_bad_desc;
  dim_t                                    d1_dim;
  row_fmt_e                                d1_fmt;
  logic                                    d1_shape;
  logic                                    d1_row_bad;
  logic                                    d1_range_stop;
  logic                                    d1_poison;
  logic            [            5:0]       d1_units;
  addr_t                                   d1_target;
  logic            [            6:0]       d1_target_low;
  logic            [ AddrWidth-13:0]       d1_target_high;

  logic                                    ready_q;
  logic                                    grant_fire;
  queue_t                                  grant_queue;
  queue_index_t                            grant_index;
  logic            [  NumQueues-1:0]       grant_hot;
  bag_fields_t     [  NumQueues-1:0]       queue_fields;
  bag_fields_t                             grant_fields;

  logic            [  MaxQueues-1:0]       queue_idle;
  logic                                    load_any;
  queue_t                                  load_pick;
  queue_index_t                            load_index;
  queue_index_t                            l1_index;
  ring_idx_t                               load_ring_index;
  logic                                    load_error;
  logic                                    l1_valid_q;
  queue_t                                  l1_queue_q;
  job_desc_t                               load_desc;
  logic                                    load_bad;

  logic            [  NumQueues-1:0]       end_request;
  queue_index_t                            end_pick;
  queue_index_t                            job_end_index;
  logic                                    end_any;
  logic                                    end_load;
  logic            [  NumQueues-1:0]       end_room_q;

  queue_index_t                            check_queue;
  logic            [  NumQueues-1:0]       check_vector;
  logic                                    check_valid;

  logic            [StopSources-1:0]       source_valid;
  stop_event_t     [StopSources-1:0]       source;
  logic            [  NumQueues-1:0]       stop_now;
  queue_index_t                            former_index;

  function automatic logic desc_usable(input row_fmt_e fmt, input dim_t dim, input stride_t stride);
    logic dim_ok;
    logic fmt_ok;
    logic stride_ok;
    dim_ok = dim >= dim_t'(MinDim) && dim <= dim_t'(MaxDim) && dim[2:0] == '0;
    fmt_ok = fmt <= FmtInt4;
    stride_ok = stride[5:0] == '0 && 16'(row_bytes(fmt, dim)) <= stride;
    return dim_ok && fmt_ok && stride_ok;
  endfunction

  // descriptor reads, takes and loads
  mrb_fetch_desc #(
      .Cfg  (Cfg),
      .Train(Train)
  ) u_desc (
      .clk             (clk),
      .rst_n           (rst_n),
      .queue_cfg       (queue_cfg),
      .queue_consumer  (queue_consumer),
      .job_pending     (job_pending),
      .job_take_valid  (job_take_valid),
      .job_take_queue  (job_take_queue),
      .req_valid       (req_valid),
      .req             (req),
      .req_take        (req_take),
      .beat_valid      (beat_valid),
      .beat            (beat),
      .queue_idle      (queue_idle),
      .load_start      (load_any),
      .load_start_queue(load_pick),
      .load_ring_index (load_ring_index),
      .load_error      (load_error),
      .load_valid      (l1_valid_q),
      .load_queue      (l1_queue_q),
      .load_desc       (load_desc),
      .load_bad        (load_bad)
  );

  // queues past the configured count never load
  always_comb begin
    queue_idle = '0;
    for (int q = 0; q < NumQueues; q++) begin
      queue_idle[q]  = state_q[q] == JobIdle;
      end_request[q] = state_q[q] == JobEnd && end_room_q[q];
    end
  end

  assign load_index = queue_index_t'(load_pick);
  assign l1_index = queue_index_t'(l1_queue_q);
  assign job_end_index = queue_index_t'(job_end.queue_id);

  mrb_rr_arb #(
      .Width(NumQueues)
  ) u_end_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (end_request),
      .advance    (end_load),
      .grant      (),
      .grant_index(end_pick),
      .grant_valid(end_any)
  );

  assign end_load = end_any && !job_end_valid;

  // only one queue can be in its check cycle, because loads are one per cycle
  always_comb begin
    check_valid = 1'b0;
    check_queue = '0;
    for (int q = 0; q < NumQueues; q++) begin
      check_vector[q] = state_q[q] == JobCheck;
      if (check_vector[q]) begin
        check_valid = 1'b1;
        check_queue = queue_index_t'(q);
      end
    end
  end

  assign start_valid = check_valid && !desc_error_q[check_queue] && !desc_bad_q[check_queue] &&
      num_bags_q[check_queue] != '0;
  assign start_queue = queue_t'(check_queue);
  assign start_offsets_addr = offsets_addr_q[check_queue];
  assign start_indices_addr = indices_addr_q[check_queue];
  assign start_weights_addr = weights_addr_q[check_queue];
  assign start_off64 = off64_q[check_queue];
  assign start_idx64 = idx64_q[check_queue];
  assign start_num_bags = num_bags_q[check_queue];
  assign start_grad = op_q[check_queue] == OpGrad;
  assign start_rows_addr = rows_addr_q[check_queue];
  assign start_state_addr = state_addr_q[check_queue];

  // a stop withdraws the queue's offer in the cycle it is seen, without a grant; a queue with a
  // gradient bag still in its pipe offers nothing, so its bags leave in bag order
  always_comb begin
    stop_now = '0;
    for (int q = 0; q < NumQueues; q++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (stop_valid[p] && queue_index_t'(stop[p].queue_id) == queue_index_t'(q) &&
            stop[p].job == job_id_q[q]) begin
          stop_now[q] = 1'b1;
        end
      end
    end
    offer_valid = '0;
    for (int q = 0; q < MaxQueues; q++) begin
      offer[q].rows = offer_rows[q] > row_count_t'(OfferRowsMax) ? OfferRowsMax :
          offer_rows[q][OfferWidth-1:0];
    end
    for (int q = 0; q < NumQueues; q++) begin
      offer_valid[q] = state_q[q] == JobRun && offer_present[q] && !stopped_q[q] && !stop_now[q] &&
          headers_q[q] == '0;
    end
  end

  assign stopped = MaxQueues'(stopped_q);

  // dispatch, gradient bags leave later through their pipe's address stage
  assign grant_ready = ready_q && !header_busy;
  assign grant_fire = grant_valid && grant_ready;
  assign grant_queue = grant.queue_id;
  assign grant_index = queue_index_t'(grant_queue);
  assign snap_table = table_q[grant_index];
  assign snap_take = grant_fire;
  assign take_valid = grant_fire;
  assign take_queue = grant_queue;

  // Select the granted queue's fields from a one-hot decode and register them, so the grant
  // input drives only the table select and the decoder. The fields hold until the check, since
  // a queue in JobRun loads no job and is not granted again in the cycle after a grant.
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      grant_hot[q] = grant_queue == queue_t'(q);
      queue_fields[q] = '0;
      queue_fields[q].first = dispatched_q[q] == '0;
      queue_fields[q].job = job_id_q[q];
      queue_fields[q].grad = op_q[q] == OpGrad;
      queue_fields[q].idx64 = idx64_q[q];
      queue_fields[q].pool = pool_q[q];
      queue_fields[q].order = order_q[q];
      queue_fields[q].oor = oor_q[q];
      queue_fields[q].out_fmt = out_fmt_q[q];
      queue_fields[q].table_id = table_q[q];
      queue_fields[q].dim = dim_q[q];
      queue_fields[q].fmt = fmt_q[q];
      queue_fields[q].unit_count = units_q[q];
      queue_fields[q].target = target_q[q];
      queue_fields[q].optimizer = optimizer_q[q];
      queue_fields[q].learning_rate = learning_rate_q[q];
      queue_fields[q].epsilon = epsilon_q[q];
      queue_fields[q].seed = seed_q[q];
      queue_fields[q].grads_addr = grads_addr_q[q];
      queue_fields[q].bag = offer_bag[q];
      queue_fields[q].rows = offer_rows[q];
      queue_fields[q].index_addr = offer_index_addr[q];
      queue_fields[q].weight_addr = offer_weight_addr[q];
      queue_fields[q].row = offer_row[q];
      queue_fields[q].row_bad = offer_row_bad[q];
      queue_fields[q].state_addr = offer_state_addr[q];
    end
    grant_fields = '0;
    for (int q = 0; q < NumQueues; q++) begin
      grant_fields = grant_fields | (queue_fields[q] & {$bits(bag_fields_t) {grant_hot[q]}});
    end
  end

  // The snapshot of the grant's table arrives from registers a cycle after the grant, so a
  // lookup bag leaves then, with its own grant and offer registered.
  assign d1_desc = snap.desc;
  assign d1_version = snap.version;
  // The count index keeps the width of the configured pool. Its upper bits are always zero, and
  // tying them here lets the timing of the units that store them see them as constants.
  assign d1_count_idx = count_idx_t'(snap.count_idx[CountUsedWidth-1:0]);
  assign d1_first = d1_fields_q.first;
  assign d1_grad = d1_fields_q.grad;
  assign bag_valid = d1_valid_q && !d1_grad;

  always_comb begin
    bag = '0;
    bag.queue_id = d1_grant_q.queue_id;
    bag.pipe = d1_grant_q.pipe;
    bag.slot = d1_grant_q.slot;
    bag.job = d1_fields_q.job;
    bag.bag = d1_fields_q.bag;
    bag.rows = d1_fields_q.rows;
    bag.pool = d1_fields_q.pool;
    bag.order = d1_fields_q.order;
    bag.fmt = d1_fmt;
    bag.dim = d1_dim;
    bag.out_fmt = d1_fields_q.out_fmt;
    bag.grad = 1'b0;
    bag.poisoned = d1_bad_desc || d1_shape || d1_range_stop;
    bag.count_idx = d1_count_idx;
    bag.version = d1_version;
    bag.table_id = d1_fields_q.table_id;
    if (Train) bag.target_addr = d1_fields_q.target;
  end

  // snapshot check, one cycle after the grant, with the descriptor checked by mrb_tblver
  assign d1_bad_desc = !snap_usable || (d1_grad && d1_first && fmt_is_quant(d1_desc.fmt));

  // A bag on a descriptor that is not valid is carried as FP32 of the smallest dimension, so the
  // pipe, the packer and the writer all size its vector alike.
  assign d1_dim = d1_bad_desc ? dim_t'(MinDim) : d1_desc.dim;
  assign d1_fmt = d1_bad_desc ? FmtFp32 : d1_desc.fmt;

  assign d1_shape = !d1_first &&
      (d1_desc.dim != d1_fields_q.dim || (d1_grad && d1_desc.fmt != d1_fields_q.fmt));
  assign d1_row_bad = d1_grad && (d1_fields_q.row_bad || d1_fields_q.row >= d1_desc.rows);
  assign d1_range_stop = d1_row_bad && d1_fields_q.oor == OorAbort;
  assign d1_poison = d1_valid_q && (d1_bad_desc || d1_shape || d1_range_stop);

  // the units of both dimensions are formed before the descriptor check picks one
  assign d1_wide = d1_grad || d1_fields_q.out_fmt == OutFp32;
  assign d1_desc_units = vector_units(d1_wide, d1_desc.dim);
  assign d1_units = !d1_first ? d1_fields_q.unit_count : d1_bad_desc ? vector_units(
      d1_wide, dim_t'(MinDim)
  ) : d1_desc_units;
  // The vector units are known late in the cycle, so the upper address bits are incremented
  // from the register beside the low sum and selected by its carry.
  assign d1_target_low = {1'b0, d1_fields_q.target[11:6]} + {1'b0, d1_units};
  assign d1_target_high = d1_fields_q.target[AddrWidth-1:12] + 1'b1;
  assign d1_target = {
    d1_target_low[6] ? d1_target_high : d1_fields_q.target[AddrWidth-1:12],
    d1_target_low[5:0],
    6'h00
  };

  always_comb begin
    init_valid = '0;
    init_valid[d1_grant_q.pipe] = d1_valid_q;
    init.slot = d1_grant_q.slot;
    init.queue_id = d1_grant_q.queue_id;
    init.job = d1_fields_q.job;
    init.bag = d1_fields_q.bag;
    init.rows = d1_fields_q.rows;
    init.index_addr = d1_fields_q.index_addr;
    init.weight_addr = d1_fields_q.weight_addr;
    init.idx64 = d1_fields_q.idx64;
    init.wsum = d1_fields_q.pool == PoolWsum;
    init.order = d1_fields_q.order;
    init.oor = d1_fields_q.oor;
    init.poisoned = d1_bad_desc || d1_shape || d1_range_stop;
    init.version = d1_version;
    init.table_id = d1_fields_q.table_id;
    init.desc = d1_desc;
    init.desc.dim = d1_dim;
    init.desc.fmt = d1_fmt;
    init.grad = d1_grad;
    init.skip = d1_row_bad;
    init.row_base = d1_desc.base;
    init.row_stride = d1_desc.stride;
    init.header = '0;

    // gradient entries read whole binary32 vectors, never the table
    if (d1_grad) begin
      init.wsum = 1'b1;
      init.order = OrderDeterministic;
      init.desc.base = d1_fields_q.grads_addr;
      init.desc.rows = '1;
      init.desc.fmt = FmtFp32;
      init.desc.stride = {4'h0, d1_units, 6'h00};
    end

    init.header.queue_id = d1_grant_q.queue_id;
    init.header.pipe = d1_grant_q.pipe;
    init.header.slot = d1_grant_q.slot;
    init.header.job = d1_fields_q.job;
    init.header.bag = d1_fields_q.bag;
    init.header.rows = d1_fields_q.rows;
    init.header.pool = PoolWsum;
    init.header.order = OrderDeterministic;
    init.header.fmt = FmtFp32;
    init.header.dim = d1_dim;
    // fmt names the FP32 entries, so the optimizer takes the row format from out_fmt
    init.header.out_fmt = d1_desc.fmt == FmtBf16 ? OutBf16 :
        d1_desc.fmt == FmtFp16 ? OutFp16 : OutFp32;
    init.header.grad = 1'b1;
    init.header.poisoned = init.poisoned;
    init.header.count_idx = d1_count_idx;
    init.header.version = d1_version;
    init.header.table_id = d1_fields_q.table_id;
    init.header.grad_row = d1_fields_q.row;
    init.header.grad_skip = d1_row_bad;
    init.header.state_addr = d1_fields_q.state_addr;
    init.header.optimizer = d1_fields_q.optimizer;
    init.header.learning_rate = d1_fields_q.learning_rate;
    init.header.epsilon = d1_fields_q.epsilon;
    init.header.seed = d1_fields_q.seed;
  end

  // stop sources: the snapshot check, the offset former and both pipes
  assign former_index = queue_index_t'(former_error_queue);

  always_comb begin
    source_valid[0] = d1_poison;
    source[0].queue_id = d1_grant_q.queue_id;
    source[0].job = d1_fields_q.job;
    source[0].bag = d1_fields_q.bag;
    source[0].error = d1_bad_desc ? ErrBadDesc : d1_shape ? ErrShapeChange : ErrIndexRange;
    source_valid[1] = former_error_valid;
    source[1].queue_id = former_error_queue;
    source[1].job = job_id_q[former_index];
    source[1].bag = former_error_bag;
    source[1].error = former_error_code;
    for (int p = 0; p < NumPorts; p++) begin
      source_valid[2+p] = stop_valid[p];
      source[2+p] = stop[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      state_q <= '{default: JobIdle};
      job_id_q <= '0;
      ring_index_q <= '0;
      op_q <= '{default: OpLookup};
      pool_q <= '{default: PoolSum};
      order_q <= '{default: OrderArrival};
      oor_q <= '{default: OorZero};
      idx64_q <= '0;
      off64_q <= '0;
      out_fmt_q <= '{default: OutFp32};
      table_q <= '0;
      num_bags_q <= '0;
      tag_q <= '0;
      offsets_addr_q <= '0;
      indices_addr_q <= '0;
      weights_addr_q <= '0;
      output_addr_q <= '0;
      desc_error_q <= '0;
      desc_bad_q <= '0;
      optimizer_q <= '{default: OptSgd};
      learning_rate_q <= '0;
      epsilon_q <= '0;
      seed_q <= '0;
      grads_addr_q <= '0;
      rows_addr_q <= '0;
      state_addr_q <= '0;
      dispatched_q <= '0;
      in_issue_q <= '0;
      stopped_q <= '0;
      error_q <= '{default: ErrNone};
      first_bad_q <= '0;
      version_q <= '0;
      dim_q <= '0;
      fmt_q <= '{default: FmtFp32};
      headers_q <= '0;
      target_q <= '0;
      units_q <= '0;
      d1_valid_q <= 1'b0;
      d1_grant_q <= '0;
      d1_hot_q <= '0;
      d1_fields_q <= '0;
      job_end_valid <= 1'b0;
      job_end <= '0;
      end_room_q <= '0;
    end else begin
      ready_q <= 1'b1;

      // load into an idle queue, then check
      if (load_any) begin
        state_q[load_index] <= JobLoad;
        ring_index_q[load_index] <= load_ring_index;
        desc_error_q[load_index] <= load_error;
      end

      if (l1_valid_q) begin
        automatic queue_index_t q = l1_index;
        state_q[q] <= JobCheck;
        op_q[q] <= load_desc.op;
        pool_q[q] <= load_desc.pool;
        order_q[q] <= load_desc.order;
        oor_q[q] <= load_desc.oor;
        idx64_q[q] <= load_desc.idx64;
        off64_q[q] <= load_desc.off64;
        out_fmt_q[q] <= load_desc.out_fmt;
        table_q[q] <= load_desc.table_id;
        num_bags_q[q] <= load_desc.num_bags;
        tag_q[q] <= load_desc.tag;
        offsets_addr_q[q] <= load_desc.offsets_addr;
        indices_addr_q[q] <= load_desc.indices_addr;
        weights_addr_q[q] <= load_desc.weights_addr;
        output_addr_q[q] <= load_desc.output_addr;
        optimizer_q[q] <= load_desc.optimizer;
        learning_rate_q[q] <= load_desc.learning_rate;
        epsilon_q[q] <= load_desc.epsilon;
        seed_q[q] <= load_desc.seed;
        grads_addr_q[q] <= load_desc.grads_addr;
        rows_addr_q[q] <= load_desc.rows_addr;
        state_addr_q[q] <= load_desc.state_addr;
        desc_bad_q[q] <= load_bad;
        job_id_q[q] <= job_id_q[q] + 1'b1;
        dispatched_q[q] <= '0;
        in_issue_q[q] <= '0;
        stopped_q[q] <= 1'b0;
        error_q[q] <= ErrNone;
        first_bad_q[q] <= NoBadBag;
        version_q[q] <= '0;
        target_q[q] <= {load_desc.output_addr[AddrWidth-1:6], 6'h00};
      end

      if (check_valid) begin
        if (desc_error_q[check_queue]) begin
          state_q[check_queue] <= JobEnd;
          error_q[check_queue] <= ErrDescRead;
        end else if (desc_bad_q[check_queue]) begin
          state_q[check_queue] <= JobEnd;
          error_q[check_queue] <= ErrBadDesc;
        end else if (num_bags_q[check_queue] == '0) begin
          state_q[check_queue] <= JobEnd;
        end else begin
          state_q[check_queue] <= JobRun;
        end
      end

      // The check stage loads in every cycle and is read only with d1_valid_q. An enable would
      // hang every one of its registers on grant_fire, which is snap_take.
      d1_valid_q <= grant_fire;
      d1_grant_q <= grant;
      d1_hot_q <= grant_hot;
      d1_fields_q <= grant_fields;
      for (int q = 0; q < NumQueues; q++) begin
        if (grant_fire && grant_hot[q]) dispatched_q[q] <= dispatched_q[q] + 1'b1;
      end

      for (int q = 0; q < NumQueues; q++) begin
        if (d1_valid_q && d1_hot_q[q]) begin
          if (d1_first) begin
            dim_q[q] <= d1_desc.dim;
            fmt_q[q] <= d1_desc.fmt;
            version_q[q] <= d1_version;
          end

          // output vector address of the queue's next lookup bag
          units_q[q]  <= d1_units;
          target_q[q] <= d1_target;
        end
      end

      // gradient bags granted but not yet sent
      for (int q = 0; q < NumQueues; q++) begin
        automatic header_count_t count = headers_q[q];
        if (grant_fire && grant_hot[q] && op_q[q] == OpGrad) count = count + 1'b1;
        if (header_sent_valid && header_sent_queue == queue_t'(q)) count = count - 1'b1;
        headers_q[q] <= count;
      end

      // bags still issuing rows, per queue
      for (int q = 0; q < NumQueues; q++) begin
        automatic in_issue_t count = in_issue_q[q];
        if (grant_fire && grant_hot[q] && offer_rows[q] != '0) begin
          count = count + 1'b1;
        end
        for (int p = 0; p < NumPorts; p++) begin
          if (issued_valid[p] && issued_queue[p] == queue_t'(q)) count = count - 1'b1;
        end
        if (!(l1_valid_q && l1_queue_q == queue_t'(q))) in_issue_q[q] <= count;
      end

      // stops keep the lowest bad bag
      for (int q = 0; q < NumQueues; q++) begin
        automatic logic [31:0] lowest = first_bad_q[q];
        automatic err_code_e code = error_q[q];
        automatic logic hit = 1'b0;
        for (int s = 0; s < StopSources; s++) begin
          if (source_valid[s] && source[s].queue_id == queue_t'(q) &&
              source[s].job == job_id_q[q] && state_q[q] == JobRun) begin
            hit = 1'b1;
            if (32'(source[s].bag) < lowest) begin
              lowest = 32'(source[s].bag);
              code   = source[s].error;
            end
          end
        end
        if (hit) begin
          stopped_q[q] <= 1'b1;
          first_bad_q[q] <= lowest;
          error_q[q] <= code;
        end
      end

      // the record waits for the last row of every dispatched bag, so an abort found late
      // still reaches it
      for (int q = 0; q < NumQueues; q++) begin
        if (state_q[q] == JobRun && (stopped_q[q] || dispatched_q[q] == num_bags_q[q]) &&
            in_issue_q[q] == '0 && headers_q[q] == '0 && !bags_busy[q] &&
            !(d1_valid_q && d1_hot_q[q])) begin
          state_q[q] <= JobEnd;
        end
      end

      // Room is taken a cycle late to keep mrb_out off the pick path. It falls only when a job end
      // of its queue is taken, and that queue is idle by then.
      end_room_q <= job_end_room[NumQueues-1:0];

      // completion to mrb_out
      if (job_end_valid && job_end_ready) begin
        job_end_valid <= 1'b0;
        state_q[job_end_index] <= JobIdle;
      end
      if (end_load) begin
        job_end_valid <= 1'b1;
        job_end.queue_id <= queue_t'(end_pick);
        job_end.job <= job_id_q[end_pick];
        job_end.op <= op_q[end_pick];
        job_end.tag <= tag_q[end_pick];
        job_end.ring_index <= ring_index_q[end_pick];
        job_end.bags <= dispatched_q[end_pick];
        job_end.error <= error_q[end_pick];
        job_end.first_bad_bag <= first_bad_q[end_pick];
        job_end.version <= version_q[end_pick];
        job_end.output_addr <= output_addr_q[end_pick];
      end
    end
  end

`ifndef SYNTHESIS
  mrb_fetch_job_end_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_end_valid && !job_end_ready |=> job_end_valid && $stable(
      job_end
  ));
  mrb_fetch_job_end_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_end_valid |-> job_end_room[job_end_index]);
  mrb_fetch_job_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n) grant_fire |-> offer_valid[grant_queue]);
  mrb_fetch_job_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) l1_valid_q |-> state_q[l1_index] == JobLoad);
  mrb_fetch_job_queue_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!grant_valid || 32'(grant_queue) < NumQueues) && (!load_any || 32'(load_pick) < NumQueues) &&
      (!former_error_valid || 32'(former_error_queue) < NumQueues));
  mrb_fetch_job_one_check :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(check_vector));
  // target_q and units_q of a queue are updated one cycle after its grant
  mrb_fetch_job_grant_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_fire |-> !(d1_valid_q && d1_grant_q.queue_id == grant_queue));
  // the fields registered at the grant still hold in the check cycle
  mrb_fetch_job_fields_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      d1_valid_q |-> d1_fields_q.job == job_id_q[queue_index_t'(d1_grant_q.queue_id)] &&
      d1_fields_q.grad == (op_q[queue_index_t'(d1_grant_q.queue_id)] == OpGrad) &&
      d1_fields_q.table_id == table_q[queue_index_t'(d1_grant_q.queue_id)] &&
      d1_fields_q.unit_count == units_q[queue_index_t'(d1_grant_q.queue_id)] &&
      d1_fields_q.target == target_q[queue_index_t'(d1_grant_q.queue_id)] &&
      d1_hot_q == NumQueues'(1) << d1_grant_q.queue_id);
  mrb_fetch_job_count_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      d1_valid_q |-> 32'(snap.count_idx) < Cfg.count_entries);
  mrb_fetch_job_snap_usable :
  assert property (@(posedge clk) disable iff (!rst_n) d1_valid_q |-> snap_usable == desc_usable(
      d1_desc.fmt, d1_desc.dim, d1_desc.stride
  ));
  mrb_fetch_job_header_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_sent_valid |-> headers_q[queue_index_t'(header_sent_queue)] != '0);
  mrb_fetch_job_header_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_fire && op_q[grant_index] == OpGrad |-> headers_q[grant_index] != '1);
  for (genvar p = 0; p < NumPorts; p++) begin : g_assert
    mrb_fetch_job_issued_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        issued_valid[p] |-> in_issue_q[queue_index_t'(issued_queue[p])] != '0);
  end
`endif

endmodule

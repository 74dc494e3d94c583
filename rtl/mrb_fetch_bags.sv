module mrb_fetch_bags
  import mrb_pkg::*;
  import mrb_fetch_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start_valid,
    input  queue_t                     start_queue,
    input  addr_t                      start_offsets_addr,
    input  addr_t                      start_indices_addr,
    input  addr_t                      start_weights_addr,
    input  logic                       start_off64,
    input  logic                       start_idx64,
    input  bag_count_t                 start_num_bags,
    input  logic                       start_grad,
    input  addr_t                      start_rows_addr,
    input  addr_t                      start_state_addr,
    input  logic       [MaxQueues-1:0] stopped,
    input  logic                       take_valid,
    input  queue_t                     take_queue,
    output logic       [ NumPorts-1:0] req_valid,
    output aux_req_t   [ NumPorts-1:0] req,
    input  logic       [ NumPorts-1:0] req_take,
    input  logic       [ NumPorts-1:0] beat_valid,
    input  aux_beat_t  [ NumPorts-1:0] beat,
    output logic       [MaxQueues-1:0] offer_present,
    output row_count_t [MaxQueues-1:0] offer_rows,
    output bag_idx_t   [MaxQueues-1:0] offer_bag,
    output addr_t      [MaxQueues-1:0] offer_index_addr,
    output addr_t      [MaxQueues-1:0] offer_weight_addr,
    output row_t       [MaxQueues-1:0] offer_row,
    output logic       [MaxQueues-1:0] offer_row_bad,
    output addr_t      [MaxQueues-1:0] offer_state_addr,
    output logic       [MaxQueues-1:0] busy,
    output logic                       error_valid,
    output queue_t                     error_queue,
    output bag_idx_t                   error_bag,
    output err_code_e                  error_code
);

  localparam int unsigned NumQueues = Cfg.num_queues;
  localparam int unsigned LeftWidth = 19;
  localparam int unsigned BagRowsWidth = $clog2(MaxBagRows + 1);
  localparam int unsigned RamDepth = (NumQueues + NumPorts - 1) / NumPorts * OffsetSlots;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned Streams = 2 * NumQueues;
  localparam int unsigned StreamWidth = $clog2(Streams);
  localparam int unsigned PickWidth = NumQueues > 1 ? $clog2(NumQueues) : 1;

  typedef logic [LeftWidth-1:0] left_t;
  typedef logic [RamAddrWidth-1:0] ram_addr_t;
  typedef entry_state_e [OffsetSlots-1:0] slot_state_t;

  // per-queue offset stream
  logic         [NumQueues-1:0]                  run_q;
  beat_addr_t   [NumQueues-1:0]                  fetch_addr_q;
  left_t        [NumQueues-1:0]                  fetch_left_q;
  slot_state_t  [NumQueues-1:0]                  buffer_state_q;
  logic         [NumQueues-1:0][OffsetSlots-1:0] buffer_error_q;
  logic         [NumQueues-1:0]                  write_sel_q;
  logic         [NumQueues-1:0]                  read_sel_q;
  logic         [NumQueues-1:0][            5:0] read_pos_q;
  logic         [NumQueues-1:0]                  off64_q;
  logic         [NumQueues-1:0]                  idx64_q;
  addr_t        [NumQueues-1:0]                  index_base_q;
  addr_t        [NumQueues-1:0]                  weight_base_q;
  bag_count_t   [NumQueues-1:0]                  bags_left_q;

  // per-queue segment row stream of a gradient job
  logic         [NumQueues-1:0]                  grad_q;
  beat_addr_t   [NumQueues-1:0]                  rows_addr_q;
  left_t        [NumQueues-1:0]                  rows_left_q;
  slot_state_t  [NumQueues-1:0]                  rows_state_q;
  logic         [NumQueues-1:0][OffsetSlots-1:0] rows_error_q;
  logic         [NumQueues-1:0]                  rows_write_sel_q;
  logic         [NumQueues-1:0]                  rows_read_sel_q;
  logic         [NumQueues-1:0][            5:0] rows_pos_q;
  addr_t        [NumQueues-1:0]                  state_base_q;

  // per-queue bag former
  logic         [NumQueues-1:0]                  stopped_q;
  logic         [NumQueues-1:0]                  ready_q;
  logic         [NumQueues-1:0]                  have_start_q;
  logic         [NumQueues-1:0][           63:0] start_q;
  bag_count_t   [NumQueues-1:0]                  formed_q;
  logic         [NumQueues-1:0]                  former_busy_q;
  logic         [NumQueues-1:0]                  offer_q;
  row_count_t   [NumQueues-1:0]                  offer_rows_q;
  addr_t        [NumQueues-1:0]                  offer_index_addr_q;
  addr_t        [NumQueues-1:0]                  offer_weight_addr_q;
  row_t         [NumQueues-1:0]                  offer_row_q;
  logic         [NumQueues-1:0]                  offer_row_bad_q;
  addr_t        [NumQueues-1:0]                  offer_state_addr_q;

  // next state of the registers that the ready flags follow
  logic         [NumQueues-1:0]                  run_d;
  slot_state_t  [NumQueues-1:0]                  buffer_state_d;
  logic         [NumQueues-1:0]                  read_sel_d;
  bag_count_t   [NumQueues-1:0]                  bags_left_d;
  logic         [NumQueues-1:0]                  grad_d;
  slot_state_t  [NumQueues-1:0]                  rows_state_d;
  logic         [NumQueues-1:0]                  rows_read_sel_d;
  logic         [NumQueues-1:0]                  ready_d;
  logic         [NumQueues-1:0]                  have_start_d;
  logic         [NumQueues-1:0]                  former_busy_d;
  logic         [NumQueues-1:0]                  offer_d;

  // former pipeline: pick, line read, word select, difference and check, address
  logic                                          f0_valid_q;
  queue_t                                        f0_queue_q;
  logic                                          f0_read_sel_q;
  logic                                          f0_rows_read_sel_q;
  logic                                          f1_valid_q;
  queue_t                                        f1_queue_q;
  logic                                          f1_error;
  logic                                          f1_need_row;
  logic                                          f1_rows_error;
  logic                                          f2_valid_q;
  queue_t                                        f2_queue_q;
  logic                                          f2_error_q;
  logic         [         63:0]                  f2_value_q;
  logic         [         63:0]                  f2_start_q;
  logic                                          f2_have_start_q;
  logic                                          f2_grad_q;
  logic                                          f2_idx64_q;
  logic                                          f2_need_row_q;
  logic                                          f2_rows_error_q;
  logic         [         63:0]                  f2_row_q;
  logic         [          5:0]                  f2_next_pos_q;
  logic                                          f2_cross_q;
  logic         [          5:0]                  f2_next_row_pos_q;
  logic                                          f2_row_cross_q;
  logic                                          f3_valid_q;
  queue_t                                        f3_queue_q;
  logic                                          f3_fail_q;
  err_code_e                                     f3_code_q;
  logic                                          f3_have_start_q;
  logic         [         63:0]                  f3_value_q;
  row_count_t                                    f3_rows_q;
  addr_t                                         f3_index_offset_q;
  addr_t                                         f3_weight_offset_q;
  row_t                                          f3_row_q;
  logic                                          f3_row_bad_q;
  logic                                          f3_need_row_q;
  logic         [          5:0]                  f3_next_pos_q;
  logic                                          f3_cross_q;
  logic         [          5:0]                  f3_next_row_pos_q;
  logic                                          f3_row_cross_q;
  logic                                          f3_commit;

  logic         [NumQueues-1:0]                  form_grant;
  logic         [PickWidth-1:0]                  form_index;
  queue_t                                        form_queue;
  logic                                          form_valid;
  logic                                          form_read_sel;
  logic                                          form_rows_read_sel;

  logic         [NumQueues-1:0]                  stream_request;
  logic         [ NumPorts-1:0][    Streams-1:0] fetch_request;
  logic         [ NumPorts-1:0][    Streams-1:0] arb_request;
  logic         [ NumPorts-1:0][StreamWidth-1:0] pick_index;
  queue_t       [ NumPorts-1:0]                  pick_queue;
  logic         [ NumPorts-1:0]                  pick_rows;
  logic         [ NumPorts-1:0]                  pick_any;
  logic         [ NumPorts-1:0]                  pick_load;
  logic         [ NumPorts-1:0]                  hold_q;
  logic         [ NumPorts-1:0][StreamWidth-1:0] hold_index_q;
  aux_req_t     [ NumPorts-1:0]                  req_q;
  queue_t       [ NumPorts-1:0]                  fetch_queue;
  logic         [ NumPorts-1:0]                  fetch_rows;

  logic         [ NumPorts-1:0]                  ram_write;
  ram_addr_t    [ NumPorts-1:0]                  ram_write_addr;
  data_t        [ NumPorts-1:0]                  ram_rdata;
  ram_addr_t                                     ram_read_addr;
  logic         [ NumPorts-1:0]                  rows_write;
  data_t        [ NumPorts-1:0]                  rows_rdata;
  ram_addr_t                                     rows_read_addr;
  logic         [ NumPorts-1:0]                  beat_rows;

  logic         [         63:0]                  f1_word;
  logic         [         63:0]                  f1_row;
  logic         [          6:0]                  f1_next_pos;
  logic         [          6:0]                  f1_next_row_pos;
  logic         [         64:0]                  f2_diff;
  logic                                          f2_bad;
  logic                                          f2_row_bad;
  left_t                                         start_rows_left;
  logic         [         25:0]                  start_rows_bytes;
  left_t                                         start_left;
  logic         [         25:0]                  start_bytes;

  // streams that want an offset or row read
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      stream_request[q] = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        fetch_request[p][q] = (q % NumPorts == p) && run_q[q] && !stopped_q[q] &&
            fetch_left_q[q] != '0 && buffer_state_q[q][write_sel_q[q]] == EntryEmpty;
        fetch_request[p][NumQueues+q] = (q % NumPorts == p) && run_q[q] && !stopped_q[q] &&
            rows_left_q[q] != '0 && rows_state_q[q][rows_write_sel_q[q]] == EntryEmpty;
        stream_request[q] = stream_request[q] || fetch_request[p][q] ||
            fetch_request[p][NumQueues+q];
      end
    end
  end

  // the pick reads the ready flags only
  mrb_rr_arb #(
      .Width(NumQueues)
  ) u_form_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ready_q),
      .advance    (1'b1),
      .grant      (form_grant),
      .grant_index(form_index),
      .grant_valid(form_valid)
  );

  assign form_queue = queue_t'(form_index);
  assign form_read_sel = |(form_grant & read_sel_q);
  assign form_rows_read_sel = |(form_grant & rows_read_sel_q);

  // offset reads, queue q on port q mod 2
  for (genvar p = 0; p < NumPorts; p++) begin : g_fetch
    // The request is registered, and its stream is left out of the pick while it waits at the
    // port, because that stream still asks for its line until the take is seen.
    assign arb_request[p] = fetch_request[p] &
        ~(hold_q[p] ? Streams'(1) << hold_index_q[p] : Streams'(0));
    assign pick_load[p] = !hold_q[p] || req_take[p];

    mrb_rr_arb #(
        .Width(Streams)
    ) u_fetch_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (arb_request[p]),
        .advance    (pick_load[p]),
        .grant      (),
        .grant_index(pick_index[p]),
        .grant_valid(pick_any[p])
    );

    assign pick_rows[p] = 32'(pick_index[p]) >= NumQueues;
    assign pick_queue[p] = pick_rows[p] ? queue_t'(32'(pick_index[p]) - NumQueues) :
        queue_t'(pick_index[p]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q[p] <= 1'b0;
        hold_index_q[p] <= '0;
        req_q[p] <= '0;
      end else if (pick_load[p]) begin
        hold_q[p] <= pick_any[p];
        hold_index_q[p] <= pick_index[p];
        req_q[p].addr <= pick_rows[p] ? {rows_addr_q[pick_queue[p]], 6'b0} :
            {fetch_addr_q[pick_queue[p]], 6'b0};
        req_q[p].beats <= 3'd1;
        req_q[p].tag <= pick_rows[p] ?
            rows_tag(rows_write_sel_q[pick_queue[p]], pick_queue[p]) :
            job_tag(TagOffset, write_sel_q[pick_queue[p]], pick_queue[p]);
      end else if (start_valid && start_queue == fetch_queue[p]) begin
        hold_q[p] <= 1'b0;
      end
    end

    // the waiting request
    assign fetch_rows[p] = 32'(hold_index_q[p]) >= NumQueues;
    assign fetch_queue[p] = fetch_rows[p] ? queue_t'(32'(hold_index_q[p]) - NumQueues) :
        queue_t'(hold_index_q[p]);
    assign req_valid[p] = hold_q[p];
    assign req[p] = req_q[p];

    assign beat_rows[p] = beat[p].tag[RowsStreamBit];
    assign ram_write[p] = beat_valid[p] && !beat_rows[p];
    assign rows_write[p] = beat_valid[p] && beat_rows[p];
    assign ram_write_addr[p] = ram_addr_t'({beat[p].tag[QueueWidth-1:1], beat[p].tag[QueueWidth]});

    mrb_ram_1r1w #(
        .Width(DataWidth),
        .Depth(RamDepth)
    ) u_buffer (
        .clk         (clk),
        .read_enable (f0_valid_q && 32'(f0_queue_q) % NumPorts == p),
        .read_addr   (ram_read_addr),
        .rdata       (ram_rdata[p]),
        .write_enable(ram_write[p]),
        .write_addr  (ram_write_addr[p]),
        .wdata       (beat[p].data)
    );

    mrb_ram_1r1w #(
        .Width(DataWidth),
        .Depth(RamDepth)
    ) u_rows (
        .clk         (clk),
        .read_enable (f0_valid_q && 32'(f0_queue_q) % NumPorts == p),
        .read_addr   (rows_read_addr),
        .rdata       (rows_rdata[p]),
        .write_enable(rows_write[p]),
        .write_addr  (ram_write_addr[p]),
        .wdata       (beat[p].data)
    );
  end

  // The line is read one cycle after the pick, from registers, because the picked queue
  // otherwise drives every read address and enable pin of both ports straight from the arbiter.
  assign ram_read_addr = ram_addr_t'({f0_queue_q[QueueWidth-1:1], f0_read_sel_q});
  assign rows_read_addr = ram_addr_t'({f0_queue_q[QueueWidth-1:1], f0_rows_read_sel_q});

  // stage 1 reads the picked queue's registers, which hold while it is busy
  assign f1_error = buffer_error_q[f1_queue_q][read_sel_q[f1_queue_q]];
  assign f1_need_row = grad_q[f1_queue_q] && have_start_q[f1_queue_q];
  assign f1_rows_error = f1_need_row && rows_error_q[f1_queue_q][rows_read_sel_q[f1_queue_q]];
  assign f1_next_pos = {1'b0, read_pos_q[f1_queue_q]} + (off64_q[f1_queue_q] ? 7'd8 : 7'd4);
  assign f1_next_row_pos = {1'b0, rows_pos_q[f1_queue_q]} +
      (idx64_q[f1_queue_q] ? 7'd8 : 7'd4);

  // word select
  always_comb begin
    data_t line;
    logic [5:2] pos;
    line = ram_rdata[f1_queue_q[0]];
    pos = read_pos_q[f1_queue_q][5:2];
    f1_word = line[pos[5:3]*64+:64];
    if (!off64_q[f1_queue_q]) begin
      f1_word = pos[2] ? {32'h0, f1_word[63:32]} : {32'h0, f1_word[31:0]};
    end
  end

  // segment row select, 32-bit rows sign-extended
  always_comb begin
    data_t line;
    logic [63:0] word;
    logic [5:2] pos;
    line = rows_rdata[f1_queue_q[0]];
    pos = rows_pos_q[f1_queue_q][5:2];
    word = line[pos[5:3]*64+:64];
    if (idx64_q[f1_queue_q]) begin
      f1_row = word;
    end else if (pos[2]) begin
      f1_row = {{32{word[63]}}, word[63:32]};
    end else begin
      f1_row = {{32{word[31]}}, word[31:0]};
    end
  end

  // bag check
  assign f2_diff = {1'b0, f2_value_q} - {1'b0, f2_start_q};
  assign f2_bad = f2_diff[64] || f2_diff[63:EntryCountWidth] != '0 ||
      (!f2_grad_q && f2_diff[EntryCountWidth-1:BagRowsWidth] != '0);
  assign f2_row_bad = f2_row_q[63] || f2_row_q[62:32] != '0;

  // stage 3 takes effect unless the job has stopped or ended
  assign f3_commit = f3_valid_q && !stopped_q[f3_queue_q] && run_q[f3_queue_q];

  assign start_bytes = 26'(start_offsets_addr[5:0]) +
      ((26'(start_num_bags) + 26'd1) << (start_off64 ? 3 : 2)) + 26'd63;
  assign start_left = left_t'(start_bytes >> 6);
  assign start_rows_bytes = 26'(start_rows_addr[5:0]) +
      (26'(start_num_bags) << (start_idx64 ? 3 : 2)) + 26'd63;
  assign start_rows_left = start_grad ? left_t'(start_rows_bytes >> 6) : '0;

  // next state of the ready inputs, in the order of their events
  always_comb begin
    run_d = run_q;
    buffer_state_d = buffer_state_q;
    read_sel_d = read_sel_q;
    bags_left_d = bags_left_q;
    grad_d = grad_q;
    rows_state_d = rows_state_q;
    rows_read_sel_d = rows_read_sel_q;
    have_start_d = have_start_q;
    former_busy_d = former_busy_q;
    offer_d = offer_q;

    // job start
    if (start_valid) begin
      run_d[start_queue] = 1'b1;
      buffer_state_d[start_queue] = '{default: EntryEmpty};
      read_sel_d[start_queue] = 1'b0;
      bags_left_d[start_queue] = start_num_bags;
      grad_d[start_queue] = start_grad;
      rows_state_d[start_queue] = '{default: EntryEmpty};
      rows_read_sel_d[start_queue] = 1'b0;
      have_start_d[start_queue] = 1'b0;
      offer_d[start_queue] = 1'b0;
    end

    // offset read issue and return
    for (int p = 0; p < NumPorts; p++) begin
      if (req_valid[p] && req_take[p] && fetch_rows[p]) begin
        rows_state_d[fetch_queue[p]][rows_write_sel_q[fetch_queue[p]]] = EntryPending;
      end else if (req_valid[p] && req_take[p]) begin
        buffer_state_d[fetch_queue[p]][write_sel_q[fetch_queue[p]]] = EntryPending;
      end
      if (beat_valid[p] && beat_rows[p]) begin
        rows_state_d[beat[p].tag[QueueWidth-1:0]][beat[p].tag[QueueWidth]] = EntryFull;
      end else if (beat_valid[p]) begin
        buffer_state_d[beat[p].tag[QueueWidth-1:0]][beat[p].tag[QueueWidth]] = EntryFull;
      end
    end

    // pick
    former_busy_d = former_busy_d | form_grant;

    // former done
    if (f3_valid_q) begin
      former_busy_d[f3_queue_q] = 1'b0;
      if (f3_cross_q) begin
        buffer_state_d[f3_queue_q][read_sel_q[f3_queue_q]] = EntryEmpty;
        read_sel_d[f3_queue_q] = !read_sel_q[f3_queue_q];
      end
      if (f3_need_row_q && f3_row_cross_q) begin
        rows_state_d[f3_queue_q][rows_read_sel_q[f3_queue_q]] = EntryEmpty;
        rows_read_sel_d[f3_queue_q] = !rows_read_sel_q[f3_queue_q];
      end
    end
    if (f3_commit) begin
      if (f3_fail_q) begin
        run_d[f3_queue_q] = 1'b0;
      end else begin
        have_start_d[f3_queue_q] = 1'b1;
        if (f3_have_start_q) offer_d[f3_queue_q] = 1'b1;
      end
    end

    // a stopped job forms nothing more
    for (int q = 0; q < NumQueues; q++) begin
      if (stopped_q[q] && !(start_valid && start_queue == queue_t'(q))) begin
        run_d[q]   = 1'b0;
        offer_d[q] = 1'b0;
      end
    end

    // take
    if (take_valid) begin
      offer_d[take_queue] = 1'b0;
      bags_left_d[take_queue] = bags_left_q[take_queue] - 1'b1;
    end

    // A stop reaches the ready flags in its own cycle, so the pick runs on at most one cycle
    // past it. busy covers that cycle.
    for (int q = 0; q < NumQueues; q++) begin
      ready_d[q] = run_d[q] && !stopped[q] && !former_busy_d[q] && !offer_d[q] &&
          (!have_start_d[q] || bags_left_d[q] != '0) &&
          buffer_state_d[q][read_sel_d[q]] == EntryFull &&
          (!grad_d[q] || !have_start_d[q] || rows_state_d[q][rows_read_sel_d[q]] == EntryFull);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
      fetch_addr_q <= '0;
      fetch_left_q <= '0;
      buffer_state_q <= '0;
      buffer_error_q <= '0;
      write_sel_q <= '0;
      read_sel_q <= '0;
      read_pos_q <= '0;
      off64_q <= '0;
      idx64_q <= '0;
      index_base_q <= '0;
      weight_base_q <= '0;
      bags_left_q <= '0;
      grad_q <= '0;
      rows_addr_q <= '0;
      rows_left_q <= '0;
      rows_state_q <= '0;
      rows_error_q <= '0;
      rows_write_sel_q <= '0;
      rows_read_sel_q <= '0;
      rows_pos_q <= '0;
      state_base_q <= '0;
      stopped_q <= '0;
      ready_q <= '0;
      have_start_q <= '0;
      start_q <= '0;
      formed_q <= '0;
      former_busy_q <= '0;
      offer_q <= '0;
      offer_rows_q <= '0;
      offer_index_addr_q <= '0;
      offer_weight_addr_q <= '0;
      offer_row_q <= '0;
      offer_row_bad_q <= '0;
      offer_state_addr_q <= '0;
      f0_valid_q <= 1'b0;
      f0_queue_q <= '0;
      f0_read_sel_q <= 1'b0;
      f0_rows_read_sel_q <= 1'b0;
      f1_valid_q <= 1'b0;
      f1_queue_q <= '0;
      f2_valid_q <= 1'b0;
      f2_queue_q <= '0;
      f2_error_q <= 1'b0;
      f2_value_q <= '0;
      f2_start_q <= '0;
      f2_have_start_q <= 1'b0;
      f2_grad_q <= 1'b0;
      f2_idx64_q <= 1'b0;
      f2_need_row_q <= 1'b0;
      f2_rows_error_q <= 1'b0;
      f2_row_q <= '0;
      f2_next_pos_q <= '0;
      f2_cross_q <= 1'b0;
      f2_next_row_pos_q <= '0;
      f2_row_cross_q <= 1'b0;
      f3_valid_q <= 1'b0;
      f3_queue_q <= '0;
      f3_fail_q <= 1'b0;
      f3_code_q <= ErrNone;
      f3_have_start_q <= 1'b0;
      f3_value_q <= '0;
      f3_rows_q <= '0;
      f3_index_offset_q <= '0;
      f3_weight_offset_q <= '0;
      f3_row_q <= '0;
      f3_row_bad_q <= 1'b0;
      f3_need_row_q <= 1'b0;
      f3_next_pos_q <= '0;
      f3_cross_q <= 1'b0;
      f3_next_row_pos_q <= '0;
      f3_row_cross_q <= 1'b0;
      error_valid <= 1'b0;
      error_queue <= '0;
      error_bag <= '0;
      error_code <= ErrNone;
    end else begin
      error_valid <= 1'b0;
      stopped_q <= stopped[NumQueues-1:0];
      ready_q <= ready_d;
      run_q <= run_d;
      buffer_state_q <= buffer_state_d;
      read_sel_q <= read_sel_d;
      bags_left_q <= bags_left_d;
      grad_q <= grad_d;
      rows_state_q <= rows_state_d;
      rows_read_sel_q <= rows_read_sel_d;
      have_start_q <= have_start_d;
      former_busy_q <= former_busy_d;
      offer_q <= offer_d;

      // job start
      if (start_valid) begin
        fetch_addr_q[start_queue] <= start_offsets_addr[AddrWidth-1:6];
        fetch_left_q[start_queue] <= start_left;
        buffer_error_q[start_queue] <= '0;
        write_sel_q[start_queue] <= 1'b0;
        read_pos_q[start_queue] <= start_offsets_addr[5:0];
        off64_q[start_queue] <= start_off64;
        idx64_q[start_queue] <= start_idx64;
        index_base_q[start_queue] <= start_indices_addr;
        weight_base_q[start_queue] <= start_weights_addr;
        rows_addr_q[start_queue] <= start_rows_addr[AddrWidth-1:6];
        rows_left_q[start_queue] <= start_rows_left;
        rows_error_q[start_queue] <= '0;
        rows_write_sel_q[start_queue] <= 1'b0;
        rows_pos_q[start_queue] <= start_rows_addr[5:0];
        state_base_q[start_queue] <= start_state_addr;
        formed_q[start_queue] <= '0;
      end

      // offset read issue and return
      for (int p = 0; p < NumPorts; p++) begin
        if (req_valid[p] && req_take[p] && fetch_rows[p]) begin
          rows_write_sel_q[fetch_queue[p]] <= !rows_write_sel_q[fetch_queue[p]];
          rows_left_q[fetch_queue[p]] <= rows_left_q[fetch_queue[p]] - 1'b1;
          rows_addr_q[fetch_queue[p]] <= rows_addr_q[fetch_queue[p]] + 1'b1;
        end else if (req_valid[p] && req_take[p]) begin
          write_sel_q[fetch_queue[p]] <= !write_sel_q[fetch_queue[p]];
          fetch_left_q[fetch_queue[p]] <= fetch_left_q[fetch_queue[p]] - 1'b1;
          fetch_addr_q[fetch_queue[p]] <= fetch_addr_q[fetch_queue[p]] + 1'b1;
        end
        if (beat_valid[p] && beat_rows[p]) begin
          rows_error_q[beat[p].tag[QueueWidth-1:0]][beat[p].tag[QueueWidth]] <= beat[p].error;
        end else if (beat_valid[p]) begin
          buffer_error_q[beat[p].tag[QueueWidth-1:0]][beat[p].tag[QueueWidth]] <= beat[p].error;
        end
      end

      // former stage 0, the pick
      f0_valid_q <= form_valid;
      if (form_valid) begin
        f0_queue_q <= form_queue;
        f0_read_sel_q <= form_read_sel;
        f0_rows_read_sel_q <= form_rows_read_sel;
      end

      // line read
      f1_valid_q <= f0_valid_q;
      if (f0_valid_q) f1_queue_q <= f0_queue_q;

      // former stage 1, word select
      f2_valid_q <= f1_valid_q;
      if (f1_valid_q) begin
        f2_queue_q <= f1_queue_q;
        f2_error_q <= f1_error;
        f2_value_q <= f1_word;
        f2_start_q <= start_q[f1_queue_q];
        f2_have_start_q <= have_start_q[f1_queue_q];
        f2_grad_q <= grad_q[f1_queue_q];
        f2_idx64_q <= idx64_q[f1_queue_q];
        f2_need_row_q <= f1_need_row;
        f2_rows_error_q <= f1_rows_error;
        f2_row_q <= f1_row;
        f2_next_pos_q <= f1_next_pos[5:0];
        f2_cross_q <= f1_next_pos[6];
        f2_next_row_pos_q <= f1_next_row_pos[5:0];
        f2_row_cross_q <= f1_next_row_pos[6];
      end

      // former stage 2, difference and check
      f3_valid_q <= f2_valid_q;
      if (f2_valid_q) begin
        f3_queue_q <= f2_queue_q;
        f3_fail_q <= f2_error_q || f2_rows_error_q || (f2_have_start_q && f2_bad);
        f3_code_q <= f2_error_q || f2_rows_error_q ? ErrOffsetRead : ErrBadOffsets;
        f3_have_start_q <= f2_have_start_q;
        f3_value_q <= f2_value_q;
        f3_rows_q <= row_count_t'(f2_diff);
        f3_index_offset_q <= f2_start_q[AddrWidth-1:0] << (f2_idx64_q ? 3 : 2);
        f3_weight_offset_q <= f2_start_q[AddrWidth-1:0] << 2;
        f3_row_q <= f2_row_q[31:0];
        f3_row_bad_q <= f2_need_row_q && f2_row_bad;
        f3_need_row_q <= f2_need_row_q;
        f3_next_pos_q <= f2_next_pos_q;
        f3_cross_q <= f2_cross_q;
        f3_next_row_pos_q <= f2_next_row_pos_q;
        f3_row_cross_q <= f2_row_cross_q;
      end

      // former stage 3, addresses
      if (f3_valid_q) begin
        read_pos_q[f3_queue_q] <= f3_next_pos_q;
        if (f3_need_row_q) rows_pos_q[f3_queue_q] <= f3_next_row_pos_q;
      end
      if (f3_commit) begin
        if (f3_fail_q) begin
          error_valid <= 1'b1;
          error_queue <= f3_queue_q;
          error_bag <= bag_idx_t'(formed_q[f3_queue_q]);
          error_code <= f3_code_q;
        end else begin
          start_q[f3_queue_q] <= f3_value_q;
          if (f3_have_start_q) begin
            offer_rows_q[f3_queue_q] <= f3_rows_q;
            offer_index_addr_q[f3_queue_q] <= index_base_q[f3_queue_q] + f3_index_offset_q;
            offer_weight_addr_q[f3_queue_q] <= weight_base_q[f3_queue_q] + f3_weight_offset_q;
            offer_row_q[f3_queue_q] <= f3_row_q;
            offer_row_bad_q[f3_queue_q] <= f3_row_bad_q;
            offer_state_addr_q[f3_queue_q] <= state_base_q[f3_queue_q] +
                AddrWidth'({f3_row_q, 2'b00});
          end
        end
      end

      if (take_valid) formed_q[take_queue] <= formed_q[take_queue] + 1'b1;
    end
  end

  // A pick or a read can still start in the cycle in which a stop arrives, so a queue with
  // its ready flag or a stream request set counts as busy.
  always_comb begin
    offer_present = '0;
    offer_rows = '0;
    offer_bag = '0;
    offer_index_addr = '0;
    offer_weight_addr = '0;
    offer_row = '0;
    offer_row_bad = '0;
    offer_state_addr = '0;
    busy = '0;
    for (int q = 0; q < NumQueues; q++) begin
      offer_present[q] = offer_q[q];
      offer_rows[q] = offer_rows_q[q];
      offer_bag[q] = bag_idx_t'(formed_q[q]);
      offer_index_addr[q] = offer_index_addr_q[q];
      offer_weight_addr[q] = offer_weight_addr_q[q];
      offer_row[q] = offer_row_q[q];
      offer_row_bad[q] = offer_row_bad_q[q];
      offer_state_addr[q] = offer_state_addr_q[q];
      busy[q] = former_busy_q[q] || ready_q[q] || stream_request[q] ||
          buffer_state_q[q][0] == EntryPending || buffer_state_q[q][1] == EntryPending ||
          rows_state_q[q][0] == EntryPending || rows_state_q[q][1] == EntryPending;
      for (int p = 0; p < NumPorts; p++) begin
        if (hold_q[p] && hold_index_q[p] == StreamWidth'(q)) busy[q] = 1'b1;
        if (hold_q[p] && hold_index_q[p] == StreamWidth'(NumQueues + q)) busy[q] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NumPorts; p++) begin : g_assert
    mrb_fetch_bags_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[p] && !req_take[p] && !start_valid |=> req_valid[p] && $stable(
        req[p]
    ));
    mrb_fetch_bags_take_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[p] && req_take[p] |-> (fetch_rows[p] ?
        rows_state_q[fetch_queue[p]][rows_write_sel_q[fetch_queue[p]]] == EntryEmpty &&
        req[p].addr == {rows_addr_q[fetch_queue[p]], 6'b0} :
        buffer_state_q[fetch_queue[p]][write_sel_q[fetch_queue[p]]] == EntryEmpty &&
        req[p].addr == {fetch_addr_q[fetch_queue[p]], 6'b0}));
    mrb_fetch_bags_beat_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[p] && !beat_rows[p] |->
        buffer_state_q[beat[p].tag[QueueWidth-1:0]][beat[p].tag[QueueWidth]] == EntryPending);
    mrb_fetch_bags_rows_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[p] && beat_rows[p] |->
        rows_state_q[beat[p].tag[QueueWidth-1:0]][beat[p].tag[QueueWidth]] == EntryPending);
    mrb_fetch_bags_beat_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[p] |-> 32'(beat[p].tag[0]) == p);
  end
  mrb_fetch_bags_take_offer :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> offer_q[take_queue]);
  mrb_fetch_bags_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !busy[start_queue]);
  mrb_fetch_bags_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      form_valid |-> !former_busy_q[form_queue] && !offer_q[form_queue] && run_q[form_queue] &&
      buffer_state_q[form_queue][read_sel_q[form_queue]] == EntryFull);
`endif

endmodule

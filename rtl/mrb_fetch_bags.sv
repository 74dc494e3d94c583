module mrb_fetch_bags
  import mrb_pkg::*;
  import mrb_fetch_pkg::*;
(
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

  localparam int unsigned LeftWidth = 19;
  localparam int unsigned BagRowsWidth = $clog2(MaxBagRows + 1);
  localparam int unsigned RamDepth = MaxQueues / NumPorts * OffsetSlots;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned Streams = 2 * MaxQueues;
  localparam int unsigned StreamWidth = $clog2(Streams);

  typedef logic [LeftWidth-1:0] left_t;
  typedef logic [RamAddrWidth-1:0] ram_addr_t;

  // per-queue offset stream
  logic         [MaxQueues-1:0]                  run_q;
  beat_addr_t   [MaxQueues-1:0]                  fetch_addr_q;
  left_t        [MaxQueues-1:0]                  fetch_left_q;
  entry_state_e [MaxQueues-1:0][OffsetSlots-1:0] buffer_state_q;
  logic         [MaxQueues-1:0][OffsetSlots-1:0] buffer_error_q;
  logic         [MaxQueues-1:0]                  write_sel_q;
  logic         [MaxQueues-1:0]                  read_sel_q;
  logic         [MaxQueues-1:0][            5:0] read_pos_q;
  logic         [MaxQueues-1:0]                  off64_q;
  logic         [MaxQueues-1:0]                  idx64_q;
  addr_t        [MaxQueues-1:0]                  index_base_q;
  addr_t        [MaxQueues-1:0]                  weight_base_q;
  bag_count_t   [MaxQueues-1:0]                  num_bags_q;

  // per-queue segment row stream of a gradient job
  logic         [MaxQueues-1:0]                  grad_q;
  beat_addr_t   [MaxQueues-1:0]                  rows_addr_q;
  left_t        [MaxQueues-1:0]                  rows_left_q;
  entry_state_e [MaxQueues-1:0][OffsetSlots-1:0] rows_state_q;
  logic         [MaxQueues-1:0][OffsetSlots-1:0] rows_error_q;
  logic         [MaxQueues-1:0]                  rows_write_sel_q;
  logic         [MaxQueues-1:0]                  rows_read_sel_q;
  logic         [MaxQueues-1:0][            5:0] rows_pos_q;
  addr_t        [MaxQueues-1:0]                  state_base_q;

  // per-queue bag former
  logic         [MaxQueues-1:0]                  have_start_q;
  logic         [MaxQueues-1:0][           63:0] start_q;
  bag_count_t   [MaxQueues-1:0]                  formed_q;
  logic         [MaxQueues-1:0]                  former_busy_q;
  logic         [MaxQueues-1:0]                  offer_q;
  row_count_t   [MaxQueues-1:0]                  offer_rows_q;
  addr_t        [MaxQueues-1:0]                  offer_index_addr_q;
  addr_t        [MaxQueues-1:0]                  offer_weight_addr_q;
  row_t         [MaxQueues-1:0]                  offer_row_q;
  logic         [MaxQueues-1:0]                  offer_row_bad_q;
  addr_t        [MaxQueues-1:0]                  offer_state_addr_q;

  // former pipeline
  logic                                          f1_valid_q;
  queue_t                                        f1_queue_q;
  logic                                          f1_error_q;
  logic         [          5:2]                  f1_pos_q;
  logic                                          f1_off64_q;
  logic                                          f1_need_row_q;
  logic                                          f1_idx64_q;
  logic                                          f1_rows_error_q;
  logic         [          5:2]                  f1_rows_pos_q;
  logic                                          f2_valid_q;
  queue_t                                        f2_queue_q;
  logic                                          f2_error_q;
  logic         [         63:0]                  f2_value_q;
  logic                                          f2_need_row_q;
  logic                                          f2_rows_error_q;
  logic         [         63:0]                  f2_row_q;

  logic         [MaxQueues-1:0]                  form_request;
  queue_t                                        form_queue;
  logic                                          form_valid;

  logic         [ NumPorts-1:0][    Streams-1:0] fetch_request;
  logic         [ NumPorts-1:0][    Streams-1:0] arb_request;
  logic         [ NumPorts-1:0]                  hold_q;
  logic         [ NumPorts-1:0][StreamWidth-1:0] hold_index_q;
  logic         [ NumPorts-1:0][StreamWidth-1:0] fetch_index;
  queue_t       [ NumPorts-1:0]                  fetch_queue;
  logic         [ NumPorts-1:0]                  fetch_rows;
  logic         [ NumPorts-1:0]                  fetch_any;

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
  logic                                          f2_row_bad;
  logic         [          6:0]                  f2_next_row_pos;
  logic                                          f2_row_cross;
  left_t                                         start_rows_left;
  logic         [         25:0]                  start_rows_bytes;
  logic         [         64:0]                  f2_diff;
  logic                                          f2_bad;
  logic         [         63:0]                  f2_start;
  logic                                          f2_cross;
  logic         [          6:0]                  f2_next_pos;
  left_t                                         start_left;
  logic         [         25:0]                  start_bytes;

  // candidates
  always_comb begin
    for (int q = 0; q < MaxQueues; q++) begin
      form_request[q] = run_q[q] && !stopped[q] && !former_busy_q[q] && !offer_q[q] &&
          (!have_start_q[q] || formed_q[q] != num_bags_q[q]) &&
          buffer_state_q[q][read_sel_q[q]] == EntryFull &&
          (!grad_q[q] || !have_start_q[q] || rows_state_q[q][rows_read_sel_q[q]] == EntryFull);
      for (int p = 0; p < NumPorts; p++) begin
        fetch_request[p][q] = (q % NumPorts == p) && run_q[q] && !stopped[q] &&
            fetch_left_q[q] != '0 && buffer_state_q[q][write_sel_q[q]] == EntryEmpty;
        fetch_request[p][MaxQueues+q] = (q % NumPorts == p) && run_q[q] && !stopped[q] &&
            rows_left_q[q] != '0 && rows_state_q[q][rows_write_sel_q[q]] == EntryEmpty;
      end
    end
  end

  mrb_rr_arb #(
      .Width(MaxQueues)
  ) u_form_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (form_request),
      .advance    (1'b1),
      .grant      (),
      .grant_index(form_queue),
      .grant_valid(form_valid)
  );

  // offset reads, queue q on port q mod 2
  for (genvar p = 0; p < NumPorts; p++) begin : g_fetch
    // a waiting request keeps its stream until taken, because a stream freed by the former or
    // a stop would otherwise move the round robin pick and change the request under the port
    assign arb_request[p] = hold_q[p] ? Streams'(1) << hold_index_q[p] : fetch_request[p];

    mrb_rr_arb #(
        .Width(Streams)
    ) u_fetch_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (arb_request[p]),
        .advance    (req_take[p]),
        .grant      (),
        .grant_index(fetch_index[p]),
        .grant_valid(fetch_any[p])
    );

    assign fetch_queue[p] = fetch_index[p][QueueWidth-1:0];
    assign fetch_rows[p] = fetch_index[p][QueueWidth];

    assign req_valid[p] = fetch_any[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q[p] <= 1'b0;
        hold_index_q[p] <= '0;
      end else begin
        hold_q[p] <= req_valid[p] && !req_take[p] &&
            !(start_valid && start_queue == fetch_queue[p]);
        hold_index_q[p] <= fetch_index[p];
      end
    end

    assign req[p].addr = fetch_rows[p] ? {rows_addr_q[fetch_queue[p]], 6'b0} :
        {fetch_addr_q[fetch_queue[p]], 6'b0};
    assign req[p].beats = 3'd1;
    assign req[p].tag = fetch_rows[p] ?
        rows_tag(rows_write_sel_q[fetch_queue[p]], fetch_queue[p]) :
        job_tag(TagOffset, write_sel_q[fetch_queue[p]], fetch_queue[p]);

    assign beat_rows[p] = beat[p].tag[RowsStreamBit];
    assign ram_write[p] = beat_valid[p] && !beat_rows[p];
    assign rows_write[p] = beat_valid[p] && beat_rows[p];
    assign ram_write_addr[p] = ram_addr_t'({beat[p].tag[QueueWidth-1:1], beat[p].tag[QueueWidth]});

    mrb_ram_1r1w #(
        .Width(DataWidth),
        .Depth(RamDepth)
    ) u_buffer (
        .clk         (clk),
        .read_enable (form_valid && 32'(form_queue) % NumPorts == p),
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
        .read_enable (form_valid && 32'(form_queue) % NumPorts == p),
        .read_addr   (rows_read_addr),
        .rdata       (rows_rdata[p]),
        .write_enable(rows_write[p]),
        .write_addr  (ram_write_addr[p]),
        .wdata       (beat[p].data)
    );
  end

  assign ram_read_addr = ram_addr_t'({form_queue[QueueWidth-1:1], read_sel_q[form_queue]});
  assign rows_read_addr = ram_addr_t'({form_queue[QueueWidth-1:1], rows_read_sel_q[form_queue]});

  // word select
  always_comb begin
    data_t line;
    line = ram_rdata[f1_queue_q[0]];
    f1_word = line[f1_pos_q[5:3]*64+:64];
    if (!f1_off64_q) begin
      f1_word = f1_pos_q[2] ? {32'h0, f1_word[63:32]} : {32'h0, f1_word[31:0]};
    end
  end

  // segment row select, 32-bit rows sign-extended
  always_comb begin
    data_t line;
    logic [63:0] word;
    line = rows_rdata[f1_queue_q[0]];
    word = line[f1_rows_pos_q[5:3]*64+:64];
    if (f1_idx64_q) begin
      f1_row = word;
    end else if (f1_rows_pos_q[2]) begin
      f1_row = {{32{word[63]}}, word[63:32]};
    end else begin
      f1_row = {{32{word[31]}}, word[31:0]};
    end
  end

  // bag check
  assign f2_start = start_q[f2_queue_q];
  assign f2_diff = {1'b0, f2_value_q} - {1'b0, f2_start};
  assign f2_bad = f2_diff[64] || f2_diff[63:EntryCountWidth] != '0 ||
      (!grad_q[f2_queue_q] && f2_diff[EntryCountWidth-1:BagRowsWidth] != '0);
  assign f2_next_pos = {1'b0, read_pos_q[f2_queue_q]} + (off64_q[f2_queue_q] ? 7'd8 : 7'd4);
  assign f2_cross = f2_next_pos[6];
  assign f2_row_bad = f2_row_q[63] || f2_row_q[62:32] != '0;
  assign f2_next_row_pos = {1'b0, rows_pos_q[f2_queue_q]} + (idx64_q[f2_queue_q] ? 7'd8 : 7'd4);
  assign f2_row_cross = f2_next_row_pos[6];

  assign start_bytes = 26'(start_offsets_addr[5:0]) +
      ((26'(start_num_bags) + 26'd1) << (start_off64 ? 3 : 2)) + 26'd63;
  assign start_left = left_t'(start_bytes >> 6);
  assign start_rows_bytes = 26'(start_rows_addr[5:0]) +
      (26'(start_num_bags) << (start_idx64 ? 3 : 2)) + 26'd63;
  assign start_rows_left = start_grad ? left_t'(start_rows_bytes >> 6) : '0;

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
      num_bags_q <= '0;
      grad_q <= '0;
      rows_addr_q <= '0;
      rows_left_q <= '0;
      rows_state_q <= '0;
      rows_error_q <= '0;
      rows_write_sel_q <= '0;
      rows_read_sel_q <= '0;
      rows_pos_q <= '0;
      state_base_q <= '0;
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
      f1_valid_q <= 1'b0;
      f1_queue_q <= '0;
      f1_error_q <= 1'b0;
      f1_pos_q <= '0;
      f1_off64_q <= 1'b0;
      f1_need_row_q <= 1'b0;
      f1_idx64_q <= 1'b0;
      f1_rows_error_q <= 1'b0;
      f1_rows_pos_q <= '0;
      f2_valid_q <= 1'b0;
      f2_queue_q <= '0;
      f2_error_q <= 1'b0;
      f2_value_q <= '0;
      f2_need_row_q <= 1'b0;
      f2_rows_error_q <= 1'b0;
      f2_row_q <= '0;
      error_valid <= 1'b0;
      error_queue <= '0;
      error_bag <= '0;
      error_code <= ErrNone;
    end else begin
      error_valid <= 1'b0;

      // job start
      if (start_valid) begin
        run_q[start_queue] <= 1'b1;
        fetch_addr_q[start_queue] <= start_offsets_addr[AddrWidth-1:6];
        fetch_left_q[start_queue] <= start_left;
        buffer_state_q[start_queue] <= '0;
        buffer_error_q[start_queue] <= '0;
        write_sel_q[start_queue] <= 1'b0;
        read_sel_q[start_queue] <= 1'b0;
        read_pos_q[start_queue] <= start_offsets_addr[5:0];
        off64_q[start_queue] <= start_off64;
        idx64_q[start_queue] <= start_idx64;
        index_base_q[start_queue] <= start_indices_addr;
        weight_base_q[start_queue] <= start_weights_addr;
        num_bags_q[start_queue] <= start_num_bags;
        grad_q[start_queue] <= start_grad;
        rows_addr_q[start_queue] <= start_rows_addr[AddrWidth-1:6];
        rows_left_q[start_queue] <= start_rows_left;
        rows_state_q[start_queue] <= '0;
        rows_error_q[start_queue] <= '0;
        rows_write_sel_q[start_queue] <= 1'b0;
        rows_read_sel_q[start_queue] <= 1'b0;
        rows_pos_q[start_queue] <= start_rows_addr[5:0];
        state_base_q[start_queue] <= start_state_addr;
        have_start_q[start_queue] <= 1'b0;
        formed_q[start_queue] <= '0;
        offer_q[start_queue] <= 1'b0;
      end

      // offset read issue and return
      for (int p = 0; p < NumPorts; p++) begin
        if (req_valid[p] && req_take[p] && fetch_rows[p]) begin
          rows_state_q[fetch_queue[p]][rows_write_sel_q[fetch_queue[p]]] <= EntryPending;
          rows_write_sel_q[fetch_queue[p]] <= !rows_write_sel_q[fetch_queue[p]];
          rows_left_q[fetch_queue[p]] <= rows_left_q[fetch_queue[p]] - 1'b1;
          rows_addr_q[fetch_queue[p]] <= rows_addr_q[fetch_queue[p]] + 1'b1;
        end else if (req_valid[p] && req_take[p]) begin
          buffer_state_q[fetch_queue[p]][write_sel_q[fetch_queue[p]]] <= EntryPending;
          write_sel_q[fetch_queue[p]] <= !write_sel_q[fetch_queue[p]];
          fetch_left_q[fetch_queue[p]] <= fetch_left_q[fetch_queue[p]] - 1'b1;
          fetch_addr_q[fetch_queue[p]] <= fetch_addr_q[fetch_queue[p]] + 1'b1;
        end
        if (beat_valid[p] && beat_rows[p]) begin
          rows_state_q[beat[p].tag[QueueWidth-1:0]][beat[p].tag[QueueWidth]] <= EntryFull;
          rows_error_q[beat[p].tag[QueueWidth-1:0]][beat[p].tag[QueueWidth]] <= beat[p].error;
        end else if (beat_valid[p]) begin
          buffer_state_q[beat[p].tag[QueueWidth-1:0]][beat[p].tag[QueueWidth]] <= EntryFull;
          buffer_error_q[beat[p].tag[QueueWidth-1:0]][beat[p].tag[QueueWidth]] <= beat[p].error;
        end
      end

      // former stage 0
      f1_valid_q <= form_valid;
      if (form_valid) begin
        former_busy_q[form_queue] <= 1'b1;
        f1_queue_q <= form_queue;
        f1_error_q <= buffer_error_q[form_queue][read_sel_q[form_queue]];
        f1_pos_q <= read_pos_q[form_queue][5:2];
        f1_off64_q <= off64_q[form_queue];
        f1_need_row_q <= grad_q[form_queue] && have_start_q[form_queue];
        f1_idx64_q <= idx64_q[form_queue];
        f1_rows_error_q <= rows_error_q[form_queue][rows_read_sel_q[form_queue]];
        f1_rows_pos_q <= rows_pos_q[form_queue][5:2];
      end

      // former stage 1
      f2_valid_q <= f1_valid_q;
      if (f1_valid_q) begin
        f2_queue_q <= f1_queue_q;
        f2_error_q <= f1_error_q;
        f2_value_q <= f1_word;
        f2_need_row_q <= f1_need_row_q;
        f2_rows_error_q <= f1_need_row_q && f1_rows_error_q;
        f2_row_q <= f1_row;
      end

      // former stage 2
      if (f2_valid_q) begin
        former_busy_q[f2_queue_q] <= 1'b0;
        read_pos_q[f2_queue_q] <= f2_next_pos[5:0];
        if (f2_cross) begin
          buffer_state_q[f2_queue_q][read_sel_q[f2_queue_q]] <= EntryEmpty;
          read_sel_q[f2_queue_q] <= !read_sel_q[f2_queue_q];
        end
        if (f2_need_row_q) begin
          rows_pos_q[f2_queue_q] <= f2_next_row_pos[5:0];
          if (f2_row_cross) begin
            rows_state_q[f2_queue_q][rows_read_sel_q[f2_queue_q]] <= EntryEmpty;
            rows_read_sel_q[f2_queue_q] <= !rows_read_sel_q[f2_queue_q];
          end
        end
        if (!stopped[f2_queue_q] && run_q[f2_queue_q]) begin
          if (f2_error_q || f2_rows_error_q || (have_start_q[f2_queue_q] && f2_bad)) begin
            run_q[f2_queue_q] <= 1'b0;
            error_valid <= 1'b1;
            error_queue <= f2_queue_q;
            error_bag <= bag_idx_t'(formed_q[f2_queue_q]);
            error_code <= f2_error_q || f2_rows_error_q ? ErrOffsetRead : ErrBadOffsets;
          end else begin
            have_start_q[f2_queue_q] <= 1'b1;
            start_q[f2_queue_q] <= f2_value_q;
            if (have_start_q[f2_queue_q]) begin
              offer_q[f2_queue_q] <= 1'b1;
              offer_rows_q[f2_queue_q] <= row_count_t'(f2_diff);
              offer_index_addr_q[f2_queue_q] <= index_base_q[f2_queue_q] +
                  (f2_start[AddrWidth-1:0] << (idx64_q[f2_queue_q] ? 3 : 2));
              offer_weight_addr_q[f2_queue_q] <= weight_base_q[f2_queue_q] +
                  (f2_start[AddrWidth-1:0] << 2);
              offer_row_q[f2_queue_q] <= f2_row_q[31:0];
              offer_row_bad_q[f2_queue_q] <= f2_need_row_q && f2_row_bad;
              offer_state_addr_q[f2_queue_q] <= state_base_q[f2_queue_q] +
                  AddrWidth'({f2_row_q[31:0], 2'b00});
            end
          end
        end
      end

      // a stopped job forms nothing more
      for (int q = 0; q < MaxQueues; q++) begin
        if (stopped[q] && !(start_valid && start_queue == queue_t'(q))) begin
          run_q[q]   <= 1'b0;
          offer_q[q] <= 1'b0;
        end
      end

      if (take_valid) begin
        offer_q[take_queue]  <= 1'b0;
        formed_q[take_queue] <= formed_q[take_queue] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < MaxQueues; q++) begin
      offer_present[q] = offer_q[q];
      offer_rows[q] = offer_rows_q[q];
      offer_bag[q] = bag_idx_t'(formed_q[q]);
      offer_index_addr[q] = offer_index_addr_q[q];
      offer_weight_addr[q] = offer_weight_addr_q[q];
      offer_row[q] = offer_row_q[q];
      offer_row_bad[q] = offer_row_bad_q[q];
      offer_state_addr[q] = offer_state_addr_q[q];
      busy[q] = former_busy_q[q] || buffer_state_q[q][0] == EntryPending ||
          buffer_state_q[q][1] == EntryPending || rows_state_q[q][0] == EntryPending ||
          rows_state_q[q][1] == EntryPending;
      for (int p = 0; p < NumPorts; p++) begin
        if (hold_q[p] && hold_index_q[p][QueueWidth-1:0] == queue_t'(q)) busy[q] = 1'b1;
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
`endif

endmodule

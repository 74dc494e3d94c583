module mrb_fetch_slots
  import mrb_pkg::*;
  import mrb_fetch_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter int unsigned OutEntries = 8,
    localparam int unsigned Slots = Cfg.slots_per_pipe
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        init_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the table fields of init are kept by mrb_fetch_issue
    input  slot_init_t                  init,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [NumPorts-1:0] poison_valid,
    input  stop_event_t  [NumPorts-1:0] poison,
    input  logic                        park_valid,
    input  slot_t                       park_slot,
    input  logic                        unpark_valid,
    input  slot_t                       unpark_slot,
    input  logic                        head_valid,
    input  head_update_t                head,
    input  logic                        window_release_valid,
    input  beat_count_t                 window_release_beats,
    input  logic                        window_return_valid,
    input  beat_count_t                 window_return_beats,
    output logic                        req_valid,
    output aux_req_t                    req,
    input  logic                        req_take,
    input  logic                        beat_valid,
    input  logic         [         7:0] beat_payload,
    input  logic                        beat_error,
    output logic                        pick_valid,
    output pick_t                       pick,
    input  logic         [         1:0] output_free,
    input  logic                        sent_valid,
    input  slot_t                       sent_slot
);

  localparam int unsigned PoolChunks = Cfg.index_chunks / 2;
  localparam int unsigned ChunkWidth = $clog2(PoolChunks);
  localparam int unsigned WeightPoolBit = 7;
  localparam int unsigned LeftWidth = $bits(row_count_t) - 2;
  localparam int unsigned SpanWidth = $bits(row_count_t) + 4;
  localparam int unsigned RowCreditWidth = $clog2(Cfg.window_rows + 1);
  localparam int unsigned BeatCreditWidth = $clog2(Cfg.window_beats + 1);
  localparam int unsigned OutCreditWidth = $clog2(OutEntries + 1);
  localparam int unsigned SlotIndexWidth = $clog2(Slots);

  typedef logic [LeftWidth-1:0] left_t;
  typedef logic [ChunkWidth-1:0] chunk_t;

  // per-slot bag progress
  logic        [          Slots-1:0]      poisoned_q;
  logic        [          Slots-1:0]      parked_q;
  logic        [          Slots-1:0]      hold_q;
  logic        [          Slots-1:0]      skip_q;
  queue_t      [          Slots-1:0]      queue_q;
  job_id_t     [          Slots-1:0]      job_q;
  bag_idx_t    [          Slots-1:0]      bag_q;
  row_count_t  [          Slots-1:0]      rows_q;
  row_count_t  [          Slots-1:0]      seq_q;
  seq_t        [          Slots-1:0]      head_q;
  logic        [          Slots-1:0]      idx64_q;
  logic        [          Slots-1:0]      wsum_q;
  logic        [          Slots-1:0]      determ_q;
  beat_count_t [          Slots-1:0]      beats_q;

  // per-slot read positions
  logic        [          Slots-1:0][6:0] index_pos_q;
  logic        [          Slots-1:0][6:0] weight_pos_q;
  beat_addr_t  [          Slots-1:0]      index_addr_q;
  beat_addr_t  [          Slots-1:0]      weight_addr_q;
  left_t       [          Slots-1:0]      index_left_q;
  left_t       [          Slots-1:0]      weight_left_q;

  logic        [ RowCreditWidth-1:0]      row_credit_q;
  logic        [BeatCreditWidth-1:0]      beat_credit_q;
  logic        [ OutCreditWidth-1:0]      out_credit_q;
  logic        [          Slots-1:0]      live_q;

  logic        [          Slots-1:0]      issuable;
  logic        [          Slots-1:0]      row_request;
  logic        [          Slots-1:0]      first_request;
  logic        [          Slots-1:0]      poison_request;
  logic        [          Slots-1:0]      skip_request;
  logic        [          Slots-1:0]      reserve;
  logic        [          Slots-1:0]      is_head;
  logic        [          Slots-1:0]      run;
  logic        [          Slots-1:0]      last_row;
  logic        [          Slots-1:0][6:0] index_step;
  logic        [          Slots-1:0][6:0] weight_step;
  logic        [          Slots-1:0]      index_leave;
  logic        [          Slots-1:0]      weight_leave;

  logic        [ SlotIndexWidth-1:0]      first_index;
  logic                                   first_ready;
  logic        [ SlotIndexWidth-1:0]      any_index;
  logic                                   any_ready;
  logic                                   pick_enable;
  logic                                   pick_fire;
  logic        [ SlotIndexWidth-1:0]      pick_index;

  logic        [        2*Slots-1:0]      fetch_request;
  logic        [        2*Slots-1:0]      fetch_grant;
  beat_addr_t                             fetch_addr;
  logic        [   SlotIndexWidth:0]      fetch_index;
  logic                                   fetch_any;
  slot_t                                  fetch_slot;
  logic                                   fetch_weight;
  chunk_t                                 fetch_chunk;
  aux_tag_t                               fetch_tag;
  logic        [          Slots-1:0]      fetch_busy;

  // read select stage and skid register behind it
  logic                                   select_valid_q;
  logic        [        2*Slots-1:0]      select_grant_q;
  logic        [   SlotIndexWidth:0]      select_index_q;
  logic                                   select_load;
  logic                                   select_advance;
  aux_req_t                               select_req;
  logic                                   skid_valid_q;
  aux_req_t                               skid_q;

  // shared chunk pools, index words in one and weights in the other
  logic        [          Slots-1:0]      index_may_take;
  logic        [          Slots-1:0]      weight_may_take;
  chunk_t                                 index_take_chunk;
  chunk_t                                 weight_take_chunk;
  chunk_t      [          Slots-1:0]      index_head_chunk;
  chunk_t      [          Slots-1:0]      weight_head_chunk;
  logic        [          Slots-1:0]      index_head_ready;
  logic        [          Slots-1:0]      weight_head_ready;
  logic        [          Slots-1:0]      index_head_error;
  logic        [          Slots-1:0]      weight_head_error;
  chunk_t      [          Slots-1:0]      index_next_chunk;
  chunk_t      [          Slots-1:0]      weight_next_chunk;
  logic        [          Slots-1:0]      index_next_ready;
  logic        [          Slots-1:0]      weight_next_ready;
  logic        [          Slots-1:0]      index_next_error;
  logic        [          Slots-1:0]      weight_next_error;
  logic        [          Slots-1:0]      index_pending;
  logic        [          Slots-1:0]      weight_pending;
  logic        [          Slots-1:0]      index_holding;
  logic        [          Slots-1:0]      weight_holding;
  logic                                   fill_weight;

  // pool updates of the last pick, applied a cycle after it
  logic                                   index_release_q;
  logic                                   weight_release_q;
  logic                                   flush_q;
  logic        [ SlotIndexWidth-1:0]      release_slot_q;

  // chunk state as the next pick sees it
  logic        [          Slots-1:0]      index_bypass;
  logic        [          Slots-1:0]      weight_bypass;
  chunk_t      [          Slots-1:0]      index_chunk;
  chunk_t      [          Slots-1:0]      weight_chunk;
  logic        [          Slots-1:0]      index_ready;
  logic        [          Slots-1:0]      weight_ready;
  logic        [          Slots-1:0]      index_error;
  logic        [          Slots-1:0]      weight_error;

  logic        [          Slots-1:0]      poison_hit;
  logic        [      SpanWidth-1:0]      init_index_bytes;
  logic        [      SpanWidth-1:0]      init_weight_bytes;

  // A slot whose head chunk is released by the previous pick still shows that chunk until the
  // pool update lands, so its next pick takes the chunk behind it instead.
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      index_bypass[s]  = index_release_q && release_slot_q == SlotIndexWidth'(s);
      weight_bypass[s] = weight_release_q && release_slot_q == SlotIndexWidth'(s);
      index_chunk[s]   = index_bypass[s] ? index_next_chunk[s] : index_head_chunk[s];
      index_ready[s]   = index_bypass[s] ? index_next_ready[s] : index_head_ready[s];
      index_error[s]   = index_bypass[s] ? index_next_error[s] : index_head_error[s];
      weight_chunk[s]  = weight_bypass[s] ? weight_next_chunk[s] : weight_head_chunk[s];
      weight_ready[s]  = weight_bypass[s] ? weight_next_ready[s] : weight_head_ready[s];
      weight_error[s]  = weight_bypass[s] ? weight_next_error[s] : weight_head_error[s];
    end
  end

  // fetch and pick candidates
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      logic have_index;
      logic have_weight;
      logic window_ok;
      logic pending;
      fetch_busy[s] = select_grant_q[s] || select_grant_q[Slots+s];
      is_head[s] = seq_q[s][SeqWidth-1:0] == head_q[s];
      have_index = index_ready[s];
      have_weight = !wsum_q[s] || weight_ready[s];
      window_ok = !determ_q[s] || is_head[s] ||
          (row_credit_q != '0 && 32'(beats_q[s]) <= 32'(beat_credit_q));
      pending = index_pending[s] || weight_pending[s];
      issuable[s] = live_q[s] && !hold_q[s] && !poisoned_q[s] && !skip_q[s] && !parked_q[s] &&
          have_index && have_weight;
      row_request[s] = issuable[s] && window_ok;
      poison_request[s] = live_q[s] && !hold_q[s] && poisoned_q[s] && !pending && !fetch_busy[s];
      skip_request[s] = live_q[s] && !hold_q[s] && !poisoned_q[s] && skip_q[s] && !parked_q[s];
      first_request[s] = poison_request[s] || skip_request[s] ||
          (row_request[s] && determ_q[s] && is_head[s]);
      reserve[s] = determ_q[s] && !is_head[s] && !poisoned_q[s] && !skip_q[s];

      // a row pick gives back the chunk it leaves, or the chunk of the last row
      run[s] = poisoned_q[s] || skip_q[s];
      last_row[s] = seq_q[s] + 1'b1 == rows_q[s];
      index_step[s] = index_pos_q[s] + (idx64_q[s] ? 7'd8 : 7'd4);
      weight_step[s] = weight_pos_q[s] + 7'd4;
      index_leave[s] = !run[s] && (last_row[s] || index_step[s][6] != index_pos_q[s][6]);
      weight_leave[s] = !run[s] && wsum_q[s] &&
          (last_row[s] || weight_step[s][6] != weight_pos_q[s][6]);

      fetch_request[s] = live_q[s] && !poisoned_q[s] && index_left_q[s] != '0 &&
          index_may_take[s] && !select_grant_q[s];
      fetch_request[Slots+s] = live_q[s] && !poisoned_q[s] && weight_left_q[s] != '0 &&
          weight_may_take[s] && !select_grant_q[Slots+s];
    end
  end

  // row issue arbiter, heads and poisoned bags first
  mrb_rr_arb #(
      .Width(Slots)
  ) u_first_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (first_request),
      .advance    (pick_enable),
      .grant      (),
      .grant_index(first_index),
      .grant_valid(first_ready)
  );

  // the second arbiter runs beside the first rather than behind it, and moves on only when its
  // grant is used
  mrb_rr_arb #(
      .Width(Slots)
  ) u_any_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (row_request | poison_request | skip_request),
      .advance    (pick_enable && !first_ready),
      .grant      (),
      .grant_index(any_index),
      .grant_valid(any_ready)
  );

  // a gradient bag's first cycle leaves the address stage free for its header
  assign pick_enable = out_credit_q != '0 && !(init_valid && init.grad);
  assign pick_fire   = pick_enable && (first_ready || any_ready);
  assign pick_index  = first_ready ? first_index : any_index;

  // Index and weight reads pass a select register and then the request register, and the
  // pool take and address step are applied as a read leaves the select register. A slot in
  // the select register is kept out of arbitration until its counts have moved.
  mrb_rr_arb #(
      .Width(2 * Slots)
  ) u_fetch_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fetch_request),
      .advance    (select_load),
      .grant      (fetch_grant),
      .grant_index(fetch_index),
      .grant_valid(fetch_any)
  );

  assign select_advance = select_valid_q && !skid_valid_q;
  assign select_load = !select_valid_q || select_advance;

  assign fetch_weight = select_index_q[SlotIndexWidth];
  assign fetch_slot = slot_t'(select_index_q[SlotIndexWidth-1:0]);
  assign fetch_chunk = fetch_weight ? weight_take_chunk : index_take_chunk;

  always_comb begin
    fetch_tag = '0;
    fetch_tag.kind = fetch_weight ? TagWeight : TagIndex;
    fetch_tag.payload[WeightPoolBit] = fetch_weight;
    fetch_tag.payload[ChunkWidth-1:0] = fetch_chunk;
  end

  // The address is an AND-OR select on the one-hot grant, so each grant bit drives one
  // address rather than the binary index driving every leaf of a 128-way mux.
  always_comb begin
    fetch_addr = '0;
    for (int s = 0; s < Slots; s++) begin
      fetch_addr |= index_addr_q[s] & {$bits(beat_addr_t) {select_grant_q[s]}};
      fetch_addr |= weight_addr_q[s] & {$bits(beat_addr_t) {select_grant_q[Slots+s]}};
    end
  end

  always_comb begin
    select_req = '0;
    select_req.addr = {fetch_addr, 6'b0};
    select_req.beats = 3'd1;
    select_req.tag = fetch_tag;
  end

  // request register with a skid entry, so the select stage never waits on req_take
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
      select_grant_q <= '0;
      select_index_q <= '0;
      req_valid <= 1'b0;
      req <= '0;
      skid_valid_q <= 1'b0;
      skid_q <= '0;
    end else begin
      if (select_load) begin
        select_valid_q <= fetch_any;
        select_grant_q <= fetch_any ? fetch_grant : '0;
        select_index_q <= fetch_index;
      end

      if (!req_valid || req_take) begin
        if (skid_valid_q) begin
          req_valid <= 1'b1;
          req <= skid_q;
          skid_valid_q <= 1'b0;
        end else begin
          req_valid <= select_advance;
          if (select_advance) req <= select_req;
        end
      end else if (select_advance) begin
        skid_valid_q <= 1'b1;
        skid_q <= select_req;
      end
    end
  end

  // chunk pools
  assign fill_weight = beat_payload[WeightPoolBit];

  mrb_fetch_index_pool #(
      .Slots (Slots),
      .Chunks(PoolChunks)
  ) u_index_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_valid   (select_advance && !fetch_weight),
      .take_slot    (fetch_slot[SlotIndexWidth-1:0]),
      .take_chunk   (index_take_chunk),
      .may_take     (index_may_take),
      .fill_valid   (beat_valid && !fill_weight),
      .fill_chunk   (beat_payload[ChunkWidth-1:0]),
      .fill_error   (beat_error),
      .release_valid(index_release_q),
      .release_slot (release_slot_q),
      .flush_valid  (flush_q),
      .flush_slot   (release_slot_q),
      .head_chunk   (index_head_chunk),
      .head_ready   (index_head_ready),
      .head_error   (index_head_error),
      .next_chunk   (index_next_chunk),
      .next_ready   (index_next_ready),
      .next_error   (index_next_error),
      .pending      (index_pending),
      .holding      (index_holding)
  );

  mrb_fetch_index_pool #(
      .Slots (Slots),
      .Chunks(PoolChunks)
  ) u_weight_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_valid   (select_advance && fetch_weight),
      .take_slot    (fetch_slot[SlotIndexWidth-1:0]),
      .take_chunk   (weight_take_chunk),
      .may_take     (weight_may_take),
      .fill_valid   (beat_valid && fill_weight),
      .fill_chunk   (beat_payload[ChunkWidth-1:0]),
      .fill_error   (beat_error),
      .release_valid(weight_release_q),
      .release_slot (release_slot_q),
      .flush_valid  (flush_q),
      .flush_slot   (release_slot_q),
      .head_chunk   (weight_head_chunk),
      .head_ready   (weight_head_ready),
      .head_error   (weight_head_error),
      .next_chunk   (weight_next_chunk),
      .next_ready   (weight_next_ready),
      .next_error   (weight_next_error),
      .pending      (weight_pending),
      .holding      (weight_holding)
  );

  // later bags of a stopped job
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      poison_hit[s] = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        if (poison_valid[p] && poison[p].queue_id == queue_q[s] && poison[p].job == job_q[s] &&
            bag_q[s] >= poison[p].bag) begin
          poison_hit[s] = 1'b1;
        end
      end
    end
  end

  assign init_index_bytes = SpanWidth'(init.index_addr[5:0]) +
      (SpanWidth'(init.rows) << (init.idx64 ? 3 : 2)) + SpanWidth'(63);
  assign init_weight_bytes = SpanWidth'(init.weight_addr[5:0]) + (SpanWidth'(init.rows) << 2) +
      SpanWidth'(63);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poisoned_q <= '0;
      parked_q <= '0;
      hold_q <= '0;
      skip_q <= '0;
      queue_q <= '0;
      job_q <= '0;
      bag_q <= '0;
      rows_q <= '0;
      seq_q <= '0;
      head_q <= '0;
      idx64_q <= '0;
      wsum_q <= '0;
      determ_q <= '0;
      beats_q <= '0;
      index_pos_q <= '0;
      weight_pos_q <= '0;
      index_addr_q <= '0;
      weight_addr_q <= '0;
      index_left_q <= '0;
      weight_left_q <= '0;
      row_credit_q <= RowCreditWidth'(Cfg.window_rows);
      beat_credit_q <= BeatCreditWidth'(Cfg.window_beats);
      out_credit_q <= OutCreditWidth'(OutEntries);
      live_q <= '0;
      pick_valid <= 1'b0;
      pick <= '0;
      index_release_q <= 1'b0;
      weight_release_q <= 1'b0;
      flush_q <= 1'b0;
      release_slot_q <= '0;
    end else begin
      // poison reaches only slots that still have rows to account for
      for (int s = 0; s < Slots; s++) begin
        if (poison_hit[s] && live_q[s]) poisoned_q[s] <= 1'b1;
      end

      // index and weight reads
      if (select_advance) begin
        if (fetch_weight) begin
          weight_left_q[fetch_slot] <= weight_left_q[fetch_slot] - 1'b1;
          weight_addr_q[fetch_slot] <= weight_addr_q[fetch_slot] + 1'b1;
        end else begin
          index_left_q[fetch_slot] <= index_left_q[fetch_slot] - 1'b1;
          index_addr_q[fetch_slot] <= index_addr_q[fetch_slot] + 1'b1;
        end
      end

      // row pick
      pick_valid <= pick_fire;
      if (pick_fire) begin
        automatic int unsigned s = 32'(pick_index);
        pick.slot <= slot_t'(pick_index);
        pick.seq <= seq_q[s][SeqWidth-1:0];
        pick.last <= run[s] || last_row[s];
        pick.reserved <= reserve[s];
        pick.poison_run <= poisoned_q[s];
        pick.skip_run <= !poisoned_q[s] && skip_q[s];
        pick.run_count <= rows_q[s] - seq_q[s];
        pick.index_chunk <= chunk_id_t'(index_chunk[s]);
        pick.index_word <= index_pos_q[s][5:2];
        pick.weight_chunk <= chunk_id_t'(weight_chunk[s]);
        pick.weight_word <= weight_pos_q[s][5:2];
        pick.index_error <= index_error[s];
        pick.weight_error <= wsum_q[s] && weight_error[s];
        pick.wsum <= wsum_q[s];
      end

      for (int s = 0; s < Slots; s++) begin
        if (pick_fire && pick_index == SlotIndexWidth'(s)) begin
          if (run[s] || last_row[s]) live_q[s] <= 1'b0;
          if (run[s]) begin
            seq_q[s] <= rows_q[s];
          end else begin
            seq_q[s] <= seq_q[s] + 1'b1;
            index_pos_q[s] <= index_step[s];
            weight_pos_q[s] <= weight_step[s];
          end
        end
      end

      index_release_q <= pick_fire && index_leave[pick_index];
      weight_release_q <= pick_fire && weight_leave[pick_index];
      flush_q <= pick_fire && run[pick_index];
      release_slot_q <= pick_index;

      // window credits
      row_credit_q <= row_credit_q + RowCreditWidth'(window_release_valid) +
          RowCreditWidth'(window_return_valid) -
          RowCreditWidth'(pick_fire && reserve[pick_index]);
      beat_credit_q <= beat_credit_q +
          (window_release_valid ? BeatCreditWidth'(window_release_beats) : '0) +
          (window_return_valid ? BeatCreditWidth'(window_return_beats) : '0) -
          (pick_fire && reserve[pick_index] ? BeatCreditWidth'(beats_q[pick_index]) : '0);
      out_credit_q <= out_credit_q + OutCreditWidth'(output_free) - OutCreditWidth'(pick_fire);

      // park and head updates from the request path and the pool
      if (park_valid) parked_q[park_slot] <= 1'b1;
      if (unpark_valid) parked_q[unpark_slot] <= 1'b0;
      if (head_valid) head_q[head.slot] <= head.seq;
      if (sent_valid) hold_q[sent_slot] <= 1'b0;

      // new bag
      if (init_valid) begin
        automatic logic hit = 1'b0;
        for (int p = 0; p < NumPorts; p++) begin
          if (poison_valid[p] && poison[p].queue_id == init.queue_id &&
              poison[p].job == init.job && init.bag >= poison[p].bag) begin
            hit = 1'b1;
          end
        end
        poisoned_q[init.slot] <= init.poisoned || hit;
        hold_q[init.slot] <= init.grad;
        skip_q[init.slot] <= init.skip;
        queue_q[init.slot] <= init.queue_id;
        job_q[init.slot] <= init.job;
        bag_q[init.slot] <= init.bag;
        rows_q[init.slot] <= init.rows;
        seq_q[init.slot] <= '0;
        live_q[init.slot] <= init.rows != '0;
        head_q[init.slot] <= '0;
        idx64_q[init.slot] <= init.idx64;
        wsum_q[init.slot] <= init.wsum;
        determ_q[init.slot] <= init.order == OrderDeterministic;
        beats_q[init.slot] <= row_data_beats(init.desc.fmt, init.desc.dim);
        index_pos_q[init.slot] <= {1'b0, init.index_addr[5:0]};
        weight_pos_q[init.slot] <= {1'b0, init.weight_addr[5:0]};
        index_addr_q[init.slot] <= init.index_addr[AddrWidth-1:6];
        weight_addr_q[init.slot] <= init.weight_addr[AddrWidth-1:6];
        if (init.poisoned || init.skip || init.rows == '0) begin
          index_left_q[init.slot]  <= '0;
          weight_left_q[init.slot] <= '0;
        end else begin
          index_left_q[init.slot]  <= left_t'(init_index_bytes >> 6);
          weight_left_q[init.slot] <= init.wsum ? left_t'(init_weight_bytes >> 6) : '0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [Slots-1:0] rows_left;

  always_comb begin
    for (int s = 0; s < Slots; s++) rows_left[s] = seq_q[s] != rows_q[s];
  end

  mrb_fetch_slots_live :
  assert property (@(posedge clk) disable iff (!rst_n) live_q == rows_left);
  mrb_fetch_slots_select_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !select_valid_q |-> select_grant_q == '0);
  mrb_fetch_slots_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) select_valid_q |-> $onehot(select_grant_q));
  mrb_fetch_slots_select_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      select_valid_q |->
      (fetch_weight ? weight_left_q[fetch_slot] : index_left_q[fetch_slot]) != '0);
  mrb_fetch_slots_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_take |=> req_valid && $stable(
      req
  ));
  mrb_fetch_slots_init_idle :
  assert property (@(posedge clk) disable iff (!rst_n) init_valid |-> !live_q[init.slot]);
  mrb_fetch_slots_init_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid |-> !index_holding[init.slot[SlotIndexWidth-1:0]] &&
      !weight_holding[init.slot[SlotIndexWidth-1:0]]);
  mrb_fetch_slots_last_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_fire && !run[pick_index] && last_row[pick_index] |-> index_left_q[pick_index] == '0 &&
      weight_left_q[pick_index] == '0);
  mrb_fetch_slots_row_credit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(row_credit_q) <= Cfg.window_rows);
  mrb_fetch_slots_beat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(beat_credit_q) <= Cfg.window_beats);
  mrb_fetch_slots_out_credit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(out_credit_q) <= OutEntries);
  mrb_fetch_slots_pick_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_fire |-> row_request[pick_index] || poison_request[pick_index] ||
      skip_request[pick_index]);
  mrb_fetch_slots_no_init_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid |-> !((index_release_q || weight_release_q || flush_q) &&
      release_slot_q == init.slot[SlotIndexWidth-1:0]));
  mrb_fetch_slots_no_parked_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_fire && !poisoned_q[pick_index] |-> !parked_q[pick_index]);
  mrb_fetch_slots_no_held_pick :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> !hold_q[pick_index]);
  mrb_fetch_slots_sent_held :
  assert property (@(posedge clk) disable iff (!rst_n) sent_valid |-> hold_q[sent_slot]);
  mrb_fetch_slots_chunk_rule :
  assert property (@(posedge clk)
      Cfg.index_chunks >= 2 * Cfg.slots_per_pipe && Cfg.index_chunks <= 256 &&
      ChunkWidth <= ChunkIdWidth);
`endif

endmodule

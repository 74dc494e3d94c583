module mrb_fetch_index_pool #(
    parameter int unsigned Slots = 64,
    parameter int unsigned Chunks = 128,
    localparam int unsigned SlotIndexWidth = $clog2(Slots),
    localparam int unsigned ChunkWidth = $clog2(Chunks),
    localparam int unsigned CountWidth = $clog2(Chunks + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      take_valid,
    input  logic [SlotIndexWidth-1:0]                 take_slot,
    output logic [    ChunkWidth-1:0]                 take_chunk,
    output logic [         Slots-1:0]                 may_take,
    input  logic                                      fill_valid,
    input  logic [    ChunkWidth-1:0]                 fill_chunk,
    input  logic                                      fill_error,
    input  logic                                      release_valid,
    input  logic [SlotIndexWidth-1:0]                 release_slot,
    input  logic                                      flush_valid,
    input  logic [SlotIndexWidth-1:0]                 flush_slot,
    output logic [         Slots-1:0][ChunkWidth-1:0] head_chunk,
    output logic [         Slots-1:0]                 head_ready,
    output logic [         Slots-1:0]                 head_error,
    output logic [         Slots-1:0][ChunkWidth-1:0] next_chunk,
    output logic [         Slots-1:0]                 next_ready,
    output logic [         Slots-1:0]                 next_error,
    output logic [         Slots-1:0]                 pending,
    output logic [         Slots-1:0]                 holding
);

  localparam int unsigned SlotCountWidth = $clog2(Slots + 1);

  typedef logic [ChunkWidth-1:0] chunk_t;
  typedef logic [CountWidth-1:0] count_t;

  // chunk links, shared by the free stack and the per-slot chains
  chunk_t [Chunks-1:0] next_q;
  logic [Chunks-1:0][SlotIndexWidth-1:0] owner_q;
  logic [Chunks-1:0] full_q;
  logic [Chunks-1:0] error_q;

  chunk_t free_head_q;
  count_t free_count_q;
  count_t free_count_d;
  logic [SlotCountWidth-1:0] empty_slots_q;
  logic [SlotCountWidth-1:0] empty_slots_d;
  logic spare_q;

  // per-slot chains, oldest chunk at the head
  chunk_t [Slots-1:0] head_q;
  chunk_t [Slots-1:0] tail_q;
  count_t [Slots-1:0] held_q;
  count_t [Slots-1:0] pending_q;
  logic [Slots-1:0] head_ready_q;
  logic [Slots-1:0] head_error_q;

  // the chunk behind the head, valid while a slot holds two or more
  chunk_t [Slots-1:0] second_q;
  logic [Slots-1:0] second_ready_q;
  logic [Slots-1:0] second_error_q;

  chunk_t popped_head;
  chunk_t stack_base;
  chunk_t release_chunk;
  logic release_last;
  chunk_t third_chunk;
  logic third_ready;
  logic third_error;
  logic take_fresh;
  logic [SlotIndexWidth-1:0] fill_owner;
  count_t flush_count;
  logic became_empty;
  logic became_holding;

  // A slot that holds no chunk may always take one, because the free count never falls below
  // the number of such slots. Any other slot takes only while two chunks stand above that
  // floor, because the read selected a cycle earlier may not have taken its chunk yet. The
  // comparison is registered from the next counts, because it starts the path through the
  // read arbiter.
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      may_take[s] = held_q[s] == '0 || spare_q;
      holding[s] = held_q[s] != '0;
      pending[s] = pending_q[s] != '0;
      next_ready[s] = second_ready_q[s] && held_q[s] > count_t'(1);
    end
  end

  assign head_chunk = head_q;
  assign head_ready = head_ready_q;
  assign head_error = head_error_q;
  assign next_chunk = second_q;
  assign next_error = second_error_q;

  // free stack, popped before a returned chunk is pushed in the same cycle
  assign take_chunk = free_head_q;
  assign popped_head = next_q[free_head_q];
  assign stack_base = take_valid ? popped_head : free_head_q;

  // a release moves the second chunk to the head and the third behind it
  assign release_chunk = head_q[release_slot];
  assign release_last = held_q[release_slot] == count_t'(1);
  assign third_chunk = next_q[second_q[release_slot]];
  assign third_ready = full_q[third_chunk] || (fill_valid && fill_chunk == third_chunk);
  assign third_error = fill_valid && fill_chunk == third_chunk ? fill_error : error_q[third_chunk];

  assign take_fresh = held_q[take_slot] == '0 ||
      (release_valid && release_slot == take_slot && release_last);
  assign fill_owner = owner_q[fill_chunk];
  assign flush_count = held_q[flush_slot];

  assign became_empty = (release_valid && release_last &&
      !(take_valid && take_slot == release_slot)) || (flush_valid && flush_count != '0);
  assign became_holding = take_valid && held_q[take_slot] == '0;

  assign free_count_d = free_count_q - count_t'(take_valid) + count_t'(release_valid) +
      (flush_valid ? flush_count : '0);
  assign empty_slots_d = empty_slots_q + SlotCountWidth'(became_empty) -
      SlotCountWidth'(became_holding);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Chunks; c++) next_q[c] <= chunk_t'(c + 1);
      owner_q <= '0;
      full_q <= '0;
      error_q <= '0;
      free_head_q <= '0;
      free_count_q <= count_t'(Chunks);
      empty_slots_q <= SlotCountWidth'(Slots);
      spare_q <= Chunks > Slots + 1;
      head_q <= '0;
      tail_q <= '0;
      held_q <= '0;
      pending_q <= '0;
      head_ready_q <= '0;
      head_error_q <= '0;
      second_q <= '0;
      second_ready_q <= '0;
      second_error_q <= '0;
    end else begin
      // chunk state
      if (take_valid) begin
        owner_q[take_chunk] <= take_slot;
        full_q[take_chunk]  <= 1'b0;
        error_q[take_chunk] <= 1'b0;
      end
      if (fill_valid) begin
        full_q[fill_chunk]  <= 1'b1;
        error_q[fill_chunk] <= fill_error;
      end

      // free stack
      if (release_valid) begin
        next_q[release_chunk] <= stack_base;
        free_head_q <= release_chunk;
      end else if (flush_valid && flush_count != '0) begin
        next_q[tail_q[flush_slot]] <= stack_base;
        free_head_q <= head_q[flush_slot];
      end else if (take_valid) begin
        free_head_q <= popped_head;
      end
      free_count_q <= free_count_d;
      empty_slots_q <= empty_slots_d;
      spare_q <= 32'(free_count_d) > 32'(empty_slots_d) + 1;

      // link a taken chunk behind the tail of its slot
      if (take_valid && !take_fresh) next_q[tail_q[take_slot]] <= take_chunk;

      for (int s = 0; s < Slots; s++) begin
        automatic logic take_here = take_valid && take_slot == SlotIndexWidth'(s);
        automatic logic release_here = release_valid && release_slot == SlotIndexWidth'(s);
        automatic logic flush_here = flush_valid && flush_slot == SlotIndexWidth'(s);
        automatic logic fill_here = fill_valid && fill_owner == SlotIndexWidth'(s);
        automatic logic fill_head = fill_here && fill_chunk == head_q[s];
        automatic logic fill_second = fill_here && fill_chunk == second_q[s];

        if (flush_here) held_q[s] <= '0;
        else held_q[s] <= held_q[s] + count_t'(take_here) - count_t'(release_here);
        pending_q[s] <= pending_q[s] + count_t'(take_here) - count_t'(fill_here);
        if (take_here) tail_q[s] <= take_chunk;

        if (flush_here) begin
          head_ready_q[s]   <= 1'b0;
          second_ready_q[s] <= 1'b0;
        end else if (release_here && !release_last) begin
          head_q[s] <= second_q[s];
          head_ready_q[s] <= second_ready_q[s] || fill_second;
          head_error_q[s] <= fill_second ? fill_error : second_error_q[s];
          if (held_q[s] == count_t'(2)) begin
            second_q[s] <= take_chunk;
            second_ready_q[s] <= 1'b0;
          end else begin
            second_q[s] <= third_chunk;
            second_ready_q[s] <= third_ready;
            second_error_q[s] <= third_error;
          end
        end else if (release_here) begin
          head_q[s] <= take_chunk;
          head_ready_q[s] <= 1'b0;
          second_ready_q[s] <= 1'b0;
        end else begin
          if (take_here && held_q[s] == '0) begin
            head_q[s] <= take_chunk;
            head_ready_q[s] <= 1'b0;
          end else if (fill_head) begin
            head_ready_q[s] <= 1'b1;
            head_error_q[s] <= fill_error;
          end
          if (take_here && held_q[s] == count_t'(1)) begin
            second_q[s] <= take_chunk;
            second_ready_q[s] <= 1'b0;
          end else if (fill_second) begin
            second_ready_q[s] <= 1'b1;
            second_error_q[s] <= fill_error;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  int unsigned held_total;
  logic [Slots-1:0] second_wrong;

  always_comb begin
    held_total = 0;
    for (int s = 0; s < Slots; s++) begin
      held_total += 32'(held_q[s]);
      second_wrong[s] = held_q[s] > count_t'(1) && (second_q[s] != next_q[head_q[s]] ||
          second_ready_q[s] != full_q[second_q[s]] ||
          second_ready_q[s] && second_error_q[s] != error_q[second_q[s]]);
    end
  end

  // no slot deadlocks on the pool. While the floor holds, a slot with no chunk is always
  // eligible, and a slot with chunks already holds the one its next row waits for.
  mrb_fetch_index_pool_floor :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count_q) >= 32'(empty_slots_q));
  mrb_fetch_index_pool_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
      spare_q == (32'(free_count_q) > 32'(empty_slots_q) + 1));
  mrb_fetch_index_pool_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) held_total + 32'(free_count_q) == Chunks);
  mrb_fetch_index_pool_take_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid |-> free_count_q != '0 &&
      (held_q[take_slot] == '0 || 32'(free_count_q) > 32'(empty_slots_q)));
  mrb_fetch_index_pool_release_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> head_ready_q[release_slot] && !flush_valid);
  mrb_fetch_index_pool_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid |-> pending_q[flush_slot] == '0 && !(take_valid && take_slot == flush_slot));
  mrb_fetch_index_pool_fill_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> !full_q[fill_chunk] && pending_q[fill_owner] != '0);
  mrb_fetch_index_pool_second :
  assert property (@(posedge clk) disable iff (!rst_n) second_wrong == '0);
  mrb_fetch_index_pool_size :
  assert property (@(posedge clk) Chunks >= Slots && Chunks == 2 ** ChunkWidth);
`endif

endmodule

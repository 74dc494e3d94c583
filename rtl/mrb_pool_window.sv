module mrb_pool_window
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    localparam int unsigned HeadPorts = 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        write_valid,
    input  pipe_beat_t                  write_beat,
    input  beat_count_t                 write_row_beats,
    output logic                        write_ready,
    input  logic        [HeadPorts-1:0] head_valid,
    input  slot_t       [HeadPorts-1:0] head_slot,
    input  seq_t        [HeadPorts-1:0] head_seq,
    output logic        [HeadPorts-1:0] head_found,
    output logic                        out_valid,
    output pipe_beat_t                  out_beat,
    input  logic                        out_ready
);

  localparam int unsigned Rows = Cfg.window_rows;
  localparam int unsigned Beats = Cfg.window_beats;
  localparam int unsigned RowIndexWidth = $clog2(Rows);
  localparam int unsigned BeatIndexWidth = $clog2(Beats);
  localparam int unsigned OutDepth = 4;

  typedef logic [RowIndexWidth-1:0] row_index_t;
  typedef logic [BeatIndexWidth-1:0] beat_ptr_t;

  typedef struct packed {
    logic        valid;
    logic        draining;
    slot_t       slot;
    seq_t        seq;
    beat_ptr_t   read_ptr;
    beat_ptr_t   tail_ptr;
    beat_count_t written;
    beat_count_t drained;
    beat_count_t total;
  } row_entry_t;

  row_entry_t                                    rows_q         [ Rows];
  beat_ptr_t                                     next_q         [Beats];

  // write side
  logic       [              Rows-1:0]           write_match;
  logic                                          match_any;
  row_index_t                                    match_index;
  logic                                          free_any;
  row_index_t                                    free_index;
  row_index_t                                    write_row;
  logic                                          write_fire;
  beat_ptr_t                                     write_ptr;
  logic       [      BeatIndexWidth:0]           fresh_q;
  logic                                          fresh_left;
  beat_ptr_t                                     recycled;
  logic                                          recycled_valid;
  logic                                          recycled_ready;
  logic                                          link_write;

  // heads
  logic       [         HeadPorts-1:0][Rows-1:0] head_match;

  // drain side
  logic       [              Rows-1:0]           candidate;
  logic                                          drain_room;
  logic                                          drain_fire;
  row_index_t                                    drain_row;
  beat_ptr_t                                     drain_ptr;
  beat_ptr_t                                     drain_next;
  logic                                          reading_q;
  pipe_beat_t                                    read_data;
  logic       [$clog2(OutDepth+1)-1:0]           out_count;

  // row lookup, lowest free entry for a new row
  always_comb begin
    match_any   = 1'b0;
    match_index = '0;
    free_any    = 1'b0;
    free_index  = '0;
    for (int e = Rows - 1; e >= 0; e--) begin
      write_match[e] = rows_q[e].valid && rows_q[e].slot == write_beat.slot &&
          rows_q[e].seq == write_beat.seq;
      if (write_match[e]) begin
        match_any   = 1'b1;
        match_index = row_index_t'(e);
      end
      if (!rows_q[e].valid) begin
        free_any   = 1'b1;
        free_index = row_index_t'(e);
      end
    end
  end

  assign write_row = match_any ? match_index : free_index;
  assign fresh_left = fresh_q != (BeatIndexWidth + 1)'(Beats);
  assign write_ptr = fresh_left ? beat_ptr_t'(fresh_q) : recycled;
  assign write_ready = (fresh_left || recycled_valid) && (match_any || free_any);
  assign write_fire = write_valid && write_ready;
  assign recycled_ready = write_fire && !fresh_left;

  // a row starts draining once its bag reaches it
  always_comb begin
    for (int port = 0; port < HeadPorts; port++) begin
      for (int e = 0; e < Rows; e++) begin
        head_match[port][e] = head_valid[port] && rows_q[e].valid &&
            rows_q[e].slot == head_slot[port] && rows_q[e].seq == head_seq[port];
      end
      head_found[port] = head_match[port] != '0;
    end
  end

  // drain pick
  always_comb begin
    for (int e = 0; e < Rows; e++) begin
      candidate[e] = rows_q[e].valid && rows_q[e].draining &&
          rows_q[e].written != rows_q[e].drained;
    end
  end

  assign drain_room = 32'(out_count) + 32'(reading_q) < OutDepth;

  mrb_rr_arb #(
      .Width(Rows)
  ) u_drain_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (candidate & {Rows{drain_room}}),
      .advance    (1'b1),
      .grant      (),
      .grant_index(drain_row),
      .grant_valid(drain_fire)
  );

  assign drain_ptr  = rows_q[drain_row].read_ptr;
  assign drain_next = next_q[drain_ptr];

  // row entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < Rows; e++) rows_q[e] <= '0;
      fresh_q   <= '0;
      reading_q <= 1'b0;
    end else begin
      for (int e = 0; e < Rows; e++) begin
        automatic logic write_here = write_fire && write_row == row_index_t'(e);
        automatic logic drain_here = drain_fire && drain_row == row_index_t'(e);
        for (int port = 0; port < HeadPorts; port++) begin
          if (head_match[port][e]) rows_q[e].draining <= 1'b1;
        end
        if (write_here && !match_any) begin
          rows_q[e] <= '{
              valid: 1'b1,
              draining: 1'b0,
              slot: write_beat.slot,
              seq: write_beat.seq,
              read_ptr: write_ptr,
              tail_ptr: write_ptr,
              written: beat_count_t'(1),
              drained: '0,
              total: write_row_beats
          };
        end else begin
          if (write_here) begin
            rows_q[e].tail_ptr <= write_ptr;
            rows_q[e].written  <= rows_q[e].written + 1'b1;
            if (rows_q[e].written == rows_q[e].drained + beat_count_t'(drain_here)) begin
              rows_q[e].read_ptr <= write_ptr;
            end
          end
          if (drain_here) begin
            rows_q[e].drained <= rows_q[e].drained + 1'b1;
            if (rows_q[e].written != rows_q[e].drained + 1'b1) rows_q[e].read_ptr <= drain_next;
            if (rows_q[e].drained + 1'b1 == rows_q[e].total) begin
              rows_q[e].valid    <= 1'b0;
              rows_q[e].draining <= 1'b0;
            end
          end
        end
      end
      if (write_fire && fresh_left) fresh_q <= fresh_q + 1'b1;
      reading_q <= drain_fire;
    end
  end

  // Beat links, written before they are followed. A row whose written beats have all drained,
  // or drain in this cycle, has given its last buffer back to the free list and takes the new
  // beat as its read pointer, so no link is written. The buffer may already hold another row's
  // beat, whose own link must not be overwritten.
  assign link_write = write_fire && match_any &&
      rows_q[match_index].written != rows_q[match_index].drained +
      beat_count_t'(drain_fire && drain_row == match_index);

  always_ff @(posedge clk) begin
    if (link_write) next_q[rows_q[match_index].tail_ptr] <= write_ptr;
  end

  // beats come back to the free list as they drain
  mrb_pool_in_fifo #(
      .T             (beat_ptr_t),
      .Depth         (Beats),
      .PushNeverWaits(1'b1)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (drain_ptr),
      .push_valid(drain_fire),
      .push_ready(),
      .pop_data  (recycled),
      .pop_valid (recycled_valid),
      .pop_ready (recycled_ready),
      .count     ()
  );

  mrb_ram_1r1w #(
      .Width($bits(pipe_beat_t)),
      .Depth(Beats)
  ) u_ram (
      .clk         (clk),
      .read_enable (drain_fire),
      .read_addr   (drain_ptr),
      .rdata       (read_data),
      .write_enable(write_fire),
      .write_addr  (write_ptr),
      .wdata       (write_beat)
  );

  mrb_fifo #(
      .T             (pipe_beat_t),
      .Depth         (OutDepth),
      .PushNeverWaits(1'b1)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (read_data),
      .push_valid(reading_q),
      .push_ready(),
      .pop_data  (out_beat),
      .pop_valid (out_valid),
      .pop_ready (out_ready),
      .count     (out_count)
  );

`ifndef SYNTHESIS
  int unsigned stored_beats;
  logic [Beats-1:0] held_q;

  // buffers holding an undrained beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      if (drain_fire) held_q[drain_ptr] <= 1'b0;
      if (write_fire) held_q[write_ptr] <= 1'b1;
    end
  end

  always_comb begin
    stored_beats = 0;
    for (int e = 0; e < Rows; e++) begin
      if (rows_q[e].valid) stored_beats += 32'(rows_q[e].written) - 32'(rows_q[e].drained);
    end
  end

  mrb_pool_window_beats_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stored_beats <= Beats);
  mrb_pool_window_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && !match_any |-> write_beat.beat == '0 && free_any);
  mrb_pool_window_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && match_any |-> write_beat.beat == beat_idx_t'(rows_q[match_index].written));
  mrb_pool_window_row_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && match_any |-> rows_q[match_index].written < rows_q[match_index].total);
  mrb_pool_window_link_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_write |-> held_q[rows_q[match_index].tail_ptr] &&
      !(drain_fire && drain_ptr == rows_q[match_index].tail_ptr));
  mrb_pool_window_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> !held_q[write_ptr]);
  mrb_pool_window_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_match));
  mrb_pool_window_one_head :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      head_match[0]
  ) && $onehot0(
      head_match[1]
  ));
  mrb_pool_window_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_beat
  ));
`endif

endmodule

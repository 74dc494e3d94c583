module mrb_axim_write
  import mrb_pkg::*;
  import mrb_axim_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic        [NumWriteClients-1:0]        run_valid,
    input  write_run_t  [NumWriteClients-1:0]        run,
    output logic        [NumWriteClients-1:0]        run_ready,
    input  logic        [NumWriteClients-1:0]        beat_valid,
    input  write_beat_t [NumWriteClients-1:0]        beat,
    output logic        [NumWriteClients-1:0]        beat_ready,
    output logic        [NumWriteClients-1:0]        done_valid,
    output write_done_t [NumWriteClients-1:0]        done,
    output axi_ax_t                                  aw,
    output logic                                     aw_valid,
    input  logic                                     aw_ready,
    output axi_w_t                                   w,
    output logic                                     w_valid,
    input  logic                                     w_ready,
    input  axi_b_t                                   b,
    input  logic                                     b_valid,
    output logic                                     b_ready
);

  localparam int unsigned Ids = Cfg.write_ids;
  localparam int unsigned IdIndexWidth = $clog2(Ids);
  localparam int unsigned FreshWidth = $clog2(Ids + 1);
  localparam int unsigned RunSlots = Ids;
  localparam int unsigned RunWidth = $clog2(RunSlots);
  localparam int unsigned RunFreshWidth = $clog2(RunSlots + 1);
  localparam int unsigned BufferBeats = 4 * Cfg.max_burst_beats;
  localparam int unsigned BufferPtrWidth = $clog2(BufferBeats);
  localparam int unsigned BufferCountWidth = $clog2(BufferBeats + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned AwDepth = 4;
  localparam int unsigned ClientWidth = $clog2(NumWriteClients);

  typedef logic [IdIndexWidth-1:0] id_index_t;
  typedef logic [RunWidth-1:0] run_slot_t;
  typedef logic [BufferPtrWidth-1:0] buffer_ptr_t;
  typedef logic [BufferCountWidth-1:0] buffer_count_t;
  typedef logic [ClientWidth-1:0] client_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
  } buffer_word_t;

  logic live_q;

  // write IDs and run slots
  logic [FreshWidth-1:0] id_fresh_q;
  logic id_fresh_left;
  logic id_recycle_valid;
  axi_id_t id_recycle;
  logic id_available;
  axi_id_t next_id;
  logic [RunFreshWidth-1:0] run_fresh_q;
  logic run_fresh_left;
  logic run_recycle_valid;
  run_slot_t run_recycle;
  logic run_available;
  run_slot_t next_run;

  // run table
  client_t [RunSlots-1:0] run_client_q;
  write_tag_t [RunSlots-1:0] run_tag_q;
  logic [RunSlots-1:0] run_error_q;
  logic [RunSlots-1:0] run_closed_q;
  beat_count_t [RunSlots-1:0] run_bursts_q;
  run_slot_t [Ids-1:0] id_run_q;

  // intake
  logic [NumWriteClients-1:0] grant;
  client_t grant_index;
  logic grant_valid;
  logic run_take;
  logic active_q;
  client_t client_q;
  run_slot_t run_slot_q;
  addr_t addr_q;
  beat_count_t remaining_q;
  beat_count_t burst_left_q;
  beat_count_t burst_len_q;
  addr_t burst_addr_q;
  write_beat_t current;
  logic current_valid;
  logic [BeatShift:0] to_page;
  beat_count_t new_len;
  logic starting;
  beat_count_t this_left;
  beat_count_t burst_len;
  addr_t burst_addr;
  logic ends_burst;
  logic ends_run;
  logic space;
  logic beat_open;
  logic beat_take;
  logic burst_close;

  // burst buffer
  buffer_ptr_t write_ptr_q;
  buffer_ptr_t read_ptr_q;
  buffer_count_t used_q;
  buffer_count_t complete_q;
  logic [BufferBeats-1:0] last_q;
  logic read_valid_q;
  logic read_last_q;
  logic buffer_read;
  buffer_word_t buffer_wdata;
  buffer_word_t buffer_rdata;
  axi_w_t out_push;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  axi_ax_t aw_push;
  logic aw_push_ready;

  // responses
  logic b_valid_q;
  axi_b_t b_q;
  id_index_t b_index;
  run_slot_t b_run;
  logic b_bad;
  logic finish;
  logic [NumWriteClients-1:0] done_valid_q;
  write_done_t [NumWriteClients-1:0] done_q;

  // ports stay idle until the cycle after the synchronized release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ID supply: every ID once after reset, then the returned ones
  assign id_fresh_left = id_fresh_q != FreshWidth'(Ids);
  assign id_available = id_fresh_left || id_recycle_valid;
  assign next_id = id_fresh_left ? axi_id_t'(id_fresh_q) : id_recycle;

  mrb_fifo #(
      .T             (axi_id_t),
      .Depth         (Ids),
      .PushNeverWaits(1'b1)
  ) u_id_recycle (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (b_q.id),
      .push_valid(b_valid_q),
      .push_ready(),
      .pop_data  (id_recycle),
      .pop_valid (id_recycle_valid),
      .pop_ready (burst_close && !id_fresh_left),
      .count     ()
  );

  // run slots, handed out the same way
  assign run_fresh_left = run_fresh_q != RunFreshWidth'(RunSlots);
  assign run_available = run_fresh_left || run_recycle_valid;
  assign next_run = run_fresh_left ? run_slot_t'(run_fresh_q) : run_recycle;

  mrb_fifo #(
      .T             (run_slot_t),
      .Depth         (RunSlots),
      .PushNeverWaits(1'b1)
  ) u_run_recycle (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (b_run),
      .push_valid(finish),
      .push_ready(),
      .pop_data  (run_recycle),
      .pop_valid (run_recycle_valid),
      .pop_ready (run_take && !run_fresh_left),
      .count     ()
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_fresh_q  <= '0;
      run_fresh_q <= '0;
    end else begin
      if (burst_close && id_fresh_left) id_fresh_q <= id_fresh_q + 1'b1;
      if (run_take && run_fresh_left) run_fresh_q <= run_fresh_q + 1'b1;
    end
  end

  // client runs, round robin, one run at a time through the intake
  mrb_rr_arb #(
      .Width(NumWriteClients)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (run_valid),
      .advance    (run_take),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign run_ready = live_q && !active_q && run_available ? grant : '0;
  assign run_take = live_q && !active_q && run_available && grant_valid;

  // cut the run into bursts as its beats arrive
  assign current = beat[client_q];
  assign current_valid = beat_valid[client_q];

  always_comb begin
    to_page = (BeatShift + 1)'(PageBeats) - (BeatShift + 1)'(addr_q[11:BeatShift]);
    new_len = remaining_q;
    if (new_len > beat_count_t'(Cfg.max_burst_beats)) new_len = beat_count_t'(Cfg.max_burst_beats);
    if ((BeatShift + 1)'(new_len) > to_page) new_len = beat_count_t'(to_page);
  end

  assign starting = burst_left_q == '0;
  assign this_left = starting ? new_len : burst_left_q;
  assign burst_len = starting ? new_len : burst_len_q;
  assign burst_addr = starting ? addr_q : burst_addr_q;
  assign ends_burst = this_left == beat_count_t'(1);
  assign ends_run = remaining_q == beat_count_t'(1);
  assign space = used_q != BufferCountWidth'(BufferBeats);

  // the last beat of a burst also takes its ID and its AW entry
  assign beat_open = active_q && space && (!ends_burst || (id_available && aw_push_ready));
  assign beat_take = beat_open && current_valid;
  assign burst_close = beat_take && ends_burst;

  always_comb begin
    beat_ready = '0;
    beat_ready[client_q] = beat_open;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      client_q <= '0;
      run_slot_q <= '0;
      addr_q <= '0;
      remaining_q <= '0;
      burst_left_q <= '0;
      burst_len_q <= '0;
      burst_addr_q <= '0;
    end else begin
      if (run_take) begin
        active_q <= 1'b1;
        client_q <= grant_index;
        run_slot_q <= next_run;
        addr_q <= {run[grant_index].addr[AddrWidth-1:BeatShift], BeatShift'(0)};
        remaining_q <= run[grant_index].beats;
        burst_left_q <= '0;
      end else if (beat_take) begin
        active_q <= !ends_run;
        addr_q <= addr_q + AddrWidth'(DataBytes);
        remaining_q <= remaining_q - 1'b1;
        burst_left_q <= this_left - 1'b1;
        burst_len_q <= burst_len;
        burst_addr_q <= burst_addr;
      end
    end
  end

  // run table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_client_q <= '0;
      run_tag_q <= '0;
      run_error_q <= '0;
      run_closed_q <= '0;
      run_bursts_q <= '0;
      id_run_q <= '0;
    end else begin
      for (int r = 0; r < RunSlots; r++) begin
        run_bursts_q[r] <= run_bursts_q[r] +
            beat_count_t'(burst_close && run_slot_q == run_slot_t'(r)) -
            beat_count_t'(b_valid_q && b_run == run_slot_t'(r));
      end
      if (b_valid_q && b_bad) run_error_q[b_run] <= 1'b1;
      if (burst_close && ends_run) run_closed_q[run_slot_q] <= 1'b1;
      if (burst_close) id_run_q[id_index_t'(next_id)] <= run_slot_q;
      if (run_take) begin
        run_client_q[next_run] <= grant_index;
        run_tag_q[next_run] <= run[grant_index].tag;
        run_error_q[next_run] <= 1'b0;
        run_closed_q[next_run] <= 1'b0;
      end
    end
  end

  // burst buffer, beats leave only once their whole burst is in
  assign buffer_wdata = '{data: current.data, strb: current.strb};
  assign buffer_read = complete_q != '0 &&
      32'(out_count) + 32'(read_valid_q) < OutDepth;

  mrb_ram_1r1w #(
      .Width($bits(buffer_word_t)),
      .Depth(BufferBeats)
  ) u_buffer (
      .clk         (clk),
      .read_enable (buffer_read),
      .read_addr   (read_ptr_q),
      .rdata       (buffer_rdata),
      .write_enable(beat_take),
      .write_addr  (write_ptr_q),
      .wdata       (buffer_wdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      used_q <= '0;
      complete_q <= '0;
      last_q <= '0;
      read_valid_q <= 1'b0;
      read_last_q <= 1'b0;
    end else begin
      if (beat_take) begin
        write_ptr_q <= write_ptr_q + 1'b1;
        last_q[write_ptr_q] <= ends_burst;
      end
      if (buffer_read) read_ptr_q <= read_ptr_q + 1'b1;
      used_q <= used_q + BufferCountWidth'(beat_take) - BufferCountWidth'(buffer_read);
      complete_q <= complete_q + (burst_close ? BufferCountWidth'(burst_len) : '0) -
          BufferCountWidth'(buffer_read);
      read_valid_q <= buffer_read;
      read_last_q <= last_q[read_ptr_q];
    end
  end

  assign out_push = '{data: buffer_rdata.data, strb: buffer_rdata.strb, last: read_last_q};

  mrb_fifo #(
      .T             (axi_w_t),
      .Depth         (OutDepth),
      .PushNeverWaits(1'b1)
  ) u_w (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (out_push),
      .push_valid(read_valid_q),
      .push_ready(),
      .pop_data  (w),
      .pop_valid (w_valid),
      .pop_ready (w_ready),
      .count     (out_count)
  );

  // address channel, in burst order as W
  always_comb begin
    aw_push = '0;
    aw_push.id = next_id;
    aw_push.addr = burst_addr;
    aw_push.len = 8'(burst_len - 1'b1);
    aw_push.size = 3'(BeatShift);
    aw_push.burst = AxiBurstIncr;
    aw_push.cache = 4'b0011;
  end

  mrb_fifo #(
      .T    (axi_ax_t),
      .Depth(AwDepth)
  ) u_aw (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (aw_push),
      .push_valid(burst_close),
      .push_ready(aw_push_ready),
      .pop_data  (aw),
      .pop_valid (aw_valid),
      .pop_ready (aw_ready),
      .count     ()
  );

  // write responses, registered before the run table
  assign b_ready = live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_q <= '0;
    end else begin
      b_valid_q <= b_valid && b_ready;
      if (b_valid && b_ready) b_q <= b;
    end
  end

  assign b_index = id_index_t'(b_q.id);
  assign b_run = id_run_q[b_index];
  assign b_bad = b_q.resp[1];
  assign finish = b_valid_q && run_closed_q[b_run] && run_bursts_q[b_run] == beat_count_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= '0;
      done_q <= '0;
    end else begin
      done_valid_q <= '0;
      if (finish) begin
        done_valid_q[run_client_q[b_run]] <= 1'b1;
        done_q[run_client_q[b_run]] <= '{tag: run_tag_q[b_run], error: run_error_q[b_run] || b_bad};
      end
    end
  end

  assign done_valid = done_valid_q;
  assign done = done_q;

`ifndef SYNTHESIS
  logic [Ids-1:0] id_busy_q;
  logic [RunWidth:0] runs_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy_q <= '0;
      runs_open_q <= '0;
    end else begin
      if (burst_close) id_busy_q[id_index_t'(next_id)] <= 1'b1;
      if (b_valid_q) id_busy_q[b_index] <= 1'b0;
      runs_open_q <= runs_open_q + (RunWidth + 1)'(run_take) - (RunWidth + 1)'($countones(done_valid_q));
    end
  end

  for (genvar c = 0; c < NumWriteClients; c++) begin : g_client_checks
    mrb_axim_write_run_stable :
    assert property (@(posedge clk) disable iff (!rst_n) run_valid[c] && !run_ready[c] |=>
                     run_valid[c] && $stable(run[c]));
    mrb_axim_write_run_beats :
    assert property (@(posedge clk) disable iff (!rst_n) run_valid[c] |->
                     run[c].beats != '0 && 32'(run[c].beats) <= MaxRowBeats);
    mrb_axim_write_run_aligned :
    assert property (@(posedge clk) disable iff (!rst_n) run_valid[c] |->
                     run[c].addr[BeatShift-1:0] == '0);
    mrb_axim_write_beat_stable :
    assert property (@(posedge clk) disable iff (!rst_n) beat_valid[c] && !beat_ready[c] |=>
                     beat_valid[c] && $stable(beat[c]));
  end

  mrb_axim_write_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> current.last == ends_run);
  mrb_axim_write_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid && !aw_ready |=>
                   aw_valid && $stable(aw));
  mrb_axim_write_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=>
                   w_valid && $stable(w));
  mrb_axim_write_no_page_cross :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |->
                   32'(aw.addr[11:0]) + 64 * (32'(aw.len) + 1) <= 4096);
  mrb_axim_write_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |->
                   32'(aw.len) < Cfg.max_burst_beats);
  mrb_axim_write_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_q |->
                   32'(b_q.id) < Ids && id_busy_q[b_index]);
  mrb_axim_write_b_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_q |-> run_bursts_q[b_run] != '0);
  mrb_axim_write_idle_in_release :
  assert property (@(posedge clk) disable iff (!rst_n) !live_q |-> !aw_valid && !w_valid);
  mrb_axim_write_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) burst_close |-> !id_busy_q[id_index_t'(next_id)]);
  mrb_axim_write_run_free :
  assert property (@(posedge clk) disable iff (!rst_n) run_take |-> run_bursts_q[next_run] == '0);
  mrb_axim_write_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active_q && id_busy_q == '0 && !b_valid_q && done_valid_q == '0 |-> runs_open_q == '0);
  mrb_axim_write_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) !(b_valid && b_ready) |=> $stable(b_q));
`endif

endmodule

module tb_mrb_pool;
  import mrb_pkg::*;
  import mrb_tb_fp_pkg::*;

  localparam mrb_cfg_t Cfg = MrbDefaultCfg;
  localparam int unsigned Slots = Cfg.slots_per_pipe;
  localparam int unsigned RandomBags = 1500;
  localparam int unsigned SpeedCycles = 6000;
  localparam int unsigned WatchdogCycles = 20000;
  localparam real DrainTarget = 0.9;
  localparam real ArrivalTarget = 0.9;
  localparam int LoneDims[5] = '{8, 64, 128, 256, 512};
  localparam int unsigned WindowBeats = Cfg.window_beats;
  localparam int SplitRounds = 4;
  localparam int SplitFillers = 64;

  // beats of one row, in order
  class row_stream;
    pipe_beat_t beats[$];
    longint unsigned start;
  endclass

  // a row or retired run of an ordered bag, not yet issued
  class issue_item;
    int seq;
    bit is_row;
    bit on_hit;
    row_stream stream;
    row_retire_t run;
  endclass

  // one bag as the testbench sees it
  class bag_model;
    slot_t slot;
    bit ordered;
    int beats;
    int fetch_head;
    bit started;
    logic [31:0] ordered_sum[MaxDim];
    issue_item items[$];
    pool_mode_e mode;
    row_fmt_e fmt;
    int dim;
    int rows;
    int data_rows;
    int zero_rows;
    int counted;
    bit error;
    bit done_seen;
    real total[MaxDim];
    real magnitude[MaxDim];
    logic [31:0] maximum[MaxDim];
    logic [31:0] single[MaxDim];
  endclass

  logic clk;
  logic rst_n;
  logic bag_valid;
  bag_ctx_t bag;
  logic retire_valid;
  row_retire_t retire;
  logic retire_ready;
  logic port_valid;
  pipe_beat_t port_beat;
  logic port_ready;
  logic hit_valid;
  pipe_beat_t hit_beat;
  logic hit_ready;
  logic deq_in_valid;
  deq_in_t deq_in;
  logic deq_in_ready;
  logic deq_out_valid;
  deq_out_t deq_out;
  logic deq_out_ready;
  logic delivered_valid;
  logic delivered_epoch;
  logic head_valid;
  head_update_t head;
  logic window_release_valid;
  beat_count_t window_release_beats;
  logic done_valid;
  bag_done_t done;
  logic drain_valid;
  slot_t drain_slot;
  logic drain_ready;
  logic acc_valid;
  acc_beat_t acc;
  logic acc_ready;

  mrb_pool #(
      .Cfg(Cfg)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bag_valid           (bag_valid),
      .bag                 (bag),
      .retire_valid        (retire_valid),
      .retire              (retire),
      .retire_ready        (retire_ready),
      .port_valid          (port_valid),
      .port_beat           (port_beat),
      .port_ready          (port_ready),
      .hit_valid           (hit_valid),
      .hit_beat            (hit_beat),
      .hit_ready           (hit_ready),
      .deq_in_valid        (deq_in_valid),
      .deq_in              (deq_in),
      .deq_in_ready        (deq_in_ready),
      .deq_out_valid       (deq_out_valid),
      .deq_out             (deq_out),
      .deq_out_ready       (deq_out_ready),
      .delivered_valid     (delivered_valid),
      .delivered_epoch     (delivered_epoch),
      .head_valid          (head_valid),
      .head                (head),
      .window_release_valid(window_release_valid),
      .window_release_beats(window_release_beats),
      .done_valid          (done_valid),
      .done                (done),
      .drain_valid         (drain_valid),
      .drain_slot          (drain_slot),
      .drain_ready         (drain_ready),
      .acc_valid           (acc_valid),
      .acc                 (acc),
      .acc_ready           (acc_ready)
  );

  mrb_dequant u_dequant (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (deq_in_valid),
      .in       (deq_in),
      .in_ready (deq_in_ready),
      .out_valid(deq_out_valid),
      .out      (deq_out),
      .out_ready(deq_out_ready)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // testbench state
  bag_model bags[Slots];
  row_stream port_streams[$];
  row_stream hit_streams[$];
  row_retire_t retire_queue[$];
  slot_t drain_queue[$];
  int unsigned seed;
  longint unsigned cycle;
  longint unsigned last_progress;
  int bags_opened;
  int poisoned_empty;
  int bags_checked;
  int beats_sent;
  int rows_sent;
  int delivered_count;
  int errors;
  bit speed_mode;
  bit generate_on;
  int port_busy_percent;
  int hit_busy_percent;
  int acc_ready_percent;
  slot_t draining[$];
  int drain_beat;
  bit drain_hold;
  bit drain_eager;
  bit small_mode;
  bit lone_mode;
  bit lone_interleave;
  bit lone_ordered;
  pool_mode_e lone_pool;
  int lone_dim;
  int lone_rows;
  bit burst_mode;
  int take_count;
  longint unsigned take_first;
  longint unsigned take_last;
  int drain_vectors;
  longint unsigned drain_first;
  longint unsigned drain_last;
  longint unsigned speed_start;
  int speed_beats;
  bit speed_measure;
  bit force_open;
  bag_ctx_t bag_next;
  int ordered_percent;
  int latency_low;
  int latency_high;
  int open_limit;
  int row_credit;
  int beat_credit;
  int reserved_rows;
  bit directed_mode;
  slot_t opened_slot;

  // window buffers as seen at the window's own write and drain
  int window_owner[WindowBeats];
  bit window_held[WindowBeats];
  int window_tail[int];
  int window_written[int];
  int window_drained[int];
  int stale_links;

  function automatic int random_range(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic void fail(input string reason);
    $display("FAIL tb_mrb_pool: %s", reason);
    $fatal(1);
  endfunction

  function automatic logic [31:0] fp32_add(input logic [31:0] a, input logic [31:0] b);
    if (is_nan32(a) || is_nan32(b)) return 32'h7fc0_0000;
    return real_to_fp32(fp32_to_real(a) + fp32_to_real(b));
  endfunction

  // index order: the first row starts the sum, every later row is one add
  function automatic void add_in_order(input bag_model model, input int e, input logic [31:0] term);
    if (model.started) model.ordered_sum[e] = fp32_add(model.ordered_sum[e], term);
    else model.ordered_sum[e] = term;
  endfunction

  // a random element in the given format
  function automatic logic [15:0] random_half(input bit brain);
    logic [15:0] value;
    value = 16'($urandom);
    if (brain) value[14:7] = 8'(random_range(117, 137));
    else if ($urandom % 16 == 0) value[14:10] = 5'd0;
    else value[14:10] = 5'(random_range(8, 22));
    if ($urandom % 32 == 0) value[14:0] = '0;
    return value;
  endfunction

  function automatic logic [31:0] random_single();
    logic [31:0] value;
    value = $urandom;
    value[30:23] = 8'(random_range(112, 142));
    if ($urandom % 32 == 0) value[30:0] = '0;
    return value;
  endfunction

  // one row: byte image, dequantized values, beats
  function automatic void make_row(input bag_model model, input slot_t slot, input int seq,
                                   input bit on_hit, input bit bad);
    logic [7:0] image[];
    logic [31:0] value[MaxDim];
    logic [15:0] scale;
    logic [15:0] bias;
    logic [31:0] weight;
    int data_bytes;
    int beats;
    row_stream stream;
    data_bytes = int'(row_data_bytes(model.fmt, dim_t'(model.dim)));
    beats = int'(row_data_beats(model.fmt, dim_t'(model.dim)));
    image = new[beats * 64 + 64];
    foreach (image[i]) image[i] = 8'($urandom);
    scale = random_half(1'b0);
    scale[14:10] = 5'(random_range(10, 18));
    bias = random_half(1'b0);
    weight = random_single();
    for (int e = 0; e < model.dim; e++) begin
      case (model.fmt)
        FmtFp32: begin
          value[e] = random_single();
          for (int k = 0; k < 4; k++) image[4*e+k] = value[e][8*k+:8];
        end
        FmtBf16: begin
          logic [15:0] half;
          half = random_half(1'b1);
          value[e] = {half, 16'h0};
          image[2*e] = half[7:0];
          image[2*e+1] = half[15:8];
        end
        FmtFp16: begin
          logic [15:0] half;
          half = random_half(1'b0);
          value[e] = real_to_fp32(fp16_to_real(half));
          image[2*e] = half[7:0];
          image[2*e+1] = half[15:8];
        end
        FmtInt8: begin
          value[e] =
              real_to_fp32(real'($signed(image[e])) * fp16_to_real(scale) + fp16_to_real(bias));
        end
        default: begin
          logic [3:0] nibble;
          nibble = e % 2 == 0 ? image[e/2][3:0] : image[e/2][7:4];
          value[e] =
              real_to_fp32(real'($signed(nibble)) * fp16_to_real(scale) + fp16_to_real(bias));
        end
      endcase
    end
    if (fmt_is_quant(model.fmt)) begin
      image[data_bytes]   = scale[7:0];
      image[data_bytes+1] = scale[15:8];
      image[data_bytes+2] = bias[7:0];
      image[data_bytes+3] = bias[15:8];
    end

    stream = new();
    stream.start = cycle + 2;
    if (model.ordered) begin
      issue_item item;
      item = new();
      item.seq = seq;
      item.is_row = 1'b1;
      item.on_hit = on_hit;
      item.stream = stream;
      model.items.push_back(item);
    end
    for (int b = 0; b < beats; b++) begin
      pipe_beat_t beat;
      beat = '0;
      beat.slot = slot;
      beat.seq = seq_t'(seq);
      beat.beat = beat_idx_t'(b);
      beat.last = b == beats - 1;
      beat.error = bad && b == beats / 2;
      beat.weight = weight;
      beat.scale = scale;
      beat.bias = bias;
      beat.epoch = 1'($urandom);
      beat.cached = on_hit;
      for (int k = 0; k < 64; k++) beat.data[8*k+:8] = image[64*b+k];
      stream.beats.push_back(beat);
    end
    if (!model.ordered) queue_stream(stream, on_hit);

    // reference
    if (bad) model.error = 1'b1;
    for (int e = 0; e < model.dim; e++) begin
      logic [31:0] term;
      real exact;
      exact = fp32_to_real(value[e]);
      term  = value[e];
      if (model.mode == PoolWsum) begin
        exact = exact * fp32_to_real(weight);
        term  = fp32_mul(value[e], weight);
      end
      model.total[e] += exact;
      model.magnitude[e] += exact < 0.0 ? -exact : exact;
      model.maximum[e] = model.data_rows == 0 ? term : fp32_max(model.maximum[e], term);
      model.single[e]  = term;
      add_in_order(model, e, term);
    end
    model.started = 1'b1;
    model.data_rows++;
    model.counted++;
    rows_sent++;
  endfunction

  function automatic void queue_stream(input row_stream stream, input bit on_hit);
    if (on_hit) hit_streams.push_back(stream);
    else if (speed_mode) port_streams.insert($urandom % (port_streams.size() + 1), stream);
    else port_streams.push_back(stream);
  endfunction

  // open a bag on a free slot and queue its rows
  function automatic void open_bag(input slot_t slot);
    bag_model model;
    int rows;
    int seq;
    bit poisoned;
    model = new();
    model.slot = slot;
    model.ordered = $urandom % 100 < ordered_percent;
    if (lone_mode) begin
      model.ordered = lone_ordered;
      model.mode = lone_pool;
      model.fmt = FmtBf16;
      model.dim = lone_dim;
      rows = lone_rows;
    end else if (burst_mode) begin
      model.ordered = 1'b0;
      model.mode = pool_mode_e'($urandom % 4);
      model.fmt = FmtBf16;
      model.dim = 128;
      rows = 8;
    end else if (small_mode) begin
      model.ordered = 1'b0;
      model.mode = pool_mode_e'($urandom % 4);
      model.fmt  = FmtFp32;
      model.dim  = 8 * random_range(1, 2);
      rows       = 1;
    end else if (speed_mode) begin
      model.mode = PoolSum;
      model.fmt  = FmtBf16;
      model.dim  = 128;
      rows       = 32;
    end else begin
      model.mode = pool_mode_e'($urandom % 4);
      model.fmt  = row_fmt_e'($urandom % 5);
      model.dim  = 8 * ($urandom % 4 == 0 ? random_range(1, 64) : random_range(1, 16));
      case ($urandom % 8)
        0: rows = 0;
        1: rows = 1;
        2: rows = random_range(10, 40);
        default: rows = random_range(2, 6);
      endcase
    end
    // a bag poisoned at dispatch retires all its rows in one poison run, and an empty one
    // carries its error in the open alone
    poisoned = !(speed_mode || small_mode || lone_mode || burst_mode) && $urandom % 12 == 0;
    if (poisoned) model.error = 1'b1;
    if (poisoned && rows == 0) poisoned_empty++;
    model.rows  = rows;
    model.beats = int'(row_data_beats(model.fmt, dim_t'(model.dim)));
    for (int e = 0; e < MaxDim; e++) begin
      model.total[e] = 0.0;
      model.magnitude[e] = 0.0;
      model.ordered_sum[e] = '0;
    end
    bags[slot] = model;
    opened_slot = slot;

    bag_next = '0;
    bag_next.slot = slot;
    bag_next.rows = 17'(rows);
    bag_next.pool = model.mode;
    bag_next.order = model.ordered ? OrderDeterministic : OrderArrival;
    bag_next.fmt = model.fmt;
    bag_next.dim = dim_t'(model.dim);
    bag_next.poisoned = poisoned;
    bags_opened++;

    seq = 0;
    while (seq < rows) begin
      int kind;
      kind = speed_mode || small_mode || lone_mode || burst_mode ? 0 : int'($urandom % 10);
      if (poisoned) kind = 9;
      if (kind < 7) begin
        make_row(model, slot, seq, speed_mode || lone_mode ? 1'b0 : 1'($urandom % 3 == 0),
                 !speed_mode && !lone_mode && !burst_mode && $urandom % 50 == 0);
        seq++;
      end else begin
        row_retire_t run;
        run.slot = slot;
        run.seq = seq_t'(seq);
        run.count = 17'(poisoned ? rows - seq : random_range(1, rows - seq));
        run.kind = poisoned || (kind == 9 && $urandom % 4 == 0) ? RetirePoison :
            kind == 7 ? RetireZero : RetireSkip;
        if (run.kind == RetireZero) begin
          model.zero_rows += int'(run.count);
          model.counted += int'(run.count);
          for (int row = 0; row < int'(run.count); row++) begin
            for (int e = 0; e < model.dim; e++) add_in_order(model, e, '0);
            model.started = 1'b1;
          end
        end
        if (run.kind == RetirePoison) model.error = 1'b1;
        if (model.ordered) begin
          issue_item item;
          item = new();
          item.seq = seq;
          item.is_row = 1'b0;
          item.run = run;
          model.items.push_back(item);
        end else begin
          retire_queue.push_back(run);
        end
        seq += int'(run.count);
      end
    end
  endfunction

  function automatic pipe_beat_t next_beat(ref row_stream streams[$], input bit whole_rows,
                                           output bit found);
    int pick;
    int ready[$];
    found = 1'b0;
    foreach (streams[i]) if (streams[i].start <= cycle) ready.push_back(i);
    if (ready.size() == 0) return '0;
    pick = whole_rows ? ready[0] : ready[$urandom%ready.size()];
    found = 1'b1;
    next_beat = streams[pick].beats.pop_front();
    if (streams[pick].beats.size() == 0) streams.delete(pick);
  endfunction

  // check one drained vector
  function automatic void check_vector(input bag_model model, input int beat,
                                       input acc_beat_t data);
    for (int lane = 0; lane < 16; lane++) begin
      int e;
      logic [31:0] got;
      logic [31:0] want;
      real bound;
      e   = 16 * beat + lane;
      got = data.data[32*lane+:32];
      if (e >= model.dim || model.error) continue;
      if (model.data_rows == 0) begin
        want = '0;
      end else if (model.ordered && model.mode != PoolMax) begin
        want = model.ordered_sum[e];
      end else if (model.mode == PoolMax) begin
        want = model.zero_rows != 0 ? fp32_max(model.maximum[e], '0) : model.maximum[e];
      end else if (model.data_rows == 1) begin
        want = model.single[e];
        if (model.zero_rows != 0 && want == 32'h8000_0000) want = '0;
      end else begin
        bound = real'(model.rows + 1) * pow2(-24) * model.magnitude[e];
        if (fp32_to_real(
                got
            ) - model.total[e] > bound || model.total[e] - fp32_to_real(
                got
            ) > bound) begin
          $display("slot %0d element %0d: got %h (%g), sum %g, bound %g", model.slot, e, got,
                   fp32_to_real(got), model.total[e], bound);
          errors++;
        end
        continue;
      end
      if (got !== want) begin
        $display("slot %0d mode %0d element %0d: got %h, want %h", model.slot, model.mode, e, got,
                 want);
        errors++;
      end
    end
    if (errors > 10) fail("vector mismatch");
  endfunction

  function automatic void clear_state();
    foreach (bags[i]) bags[i] = null;
    port_streams.delete();
    hit_streams.delete();
    retire_queue.delete();
    drain_queue.delete();
    draining.delete();
    drain_beat = 0;
    rows_sent = 0;
    delivered_count = 0;
    row_credit = int'(Cfg.window_rows);
    beat_credit = int'(Cfg.window_beats);
    reserved_rows = 0;
  endfunction

  // The testbench issues ordered bags as mrb_fetch does. A row at the last
  // reported head goes without window space and every other row or run first
  // takes a row and its beats from the credits. A run gives its space back at
  // once, a row when the pool releases it.
  function automatic void issue_ordered();
    int ready[$];
    bag_model model;
    issue_item item;
    bit reserve;
    if (directed_mode) return;
    foreach (bags[i]) begin
      if (bags[i] != null && bags[i].items.size() != 0) begin
        model = bags[i];
        item  = model.items[0];
        if (item.seq == model.fetch_head || (row_credit >= 1 && beat_credit >= model.beats)) begin
          ready.push_back(i);
        end
      end
    end
    if (ready.size() == 0) return;
    model = bags[ready[$urandom%ready.size()]];
    item = model.items.pop_front();
    reserve = item.seq != model.fetch_head;
    if (item.is_row) begin
      foreach (item.stream.beats[b]) item.stream.beats[b].reserved = reserve;
      item.stream.start = cycle + longint'(random_range(latency_low, latency_high));
      queue_stream(item.stream, item.on_hit);
      if (reserve) begin
        row_credit--;
        beat_credit -= model.beats;
        reserved_rows++;
      end
    end else begin
      retire_queue.push_back(item.run);
    end
  endfunction

  // drivers and monitors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bag_valid    <= 1'b0;
      bag          <= '0;
      port_valid   <= 1'b0;
      port_beat    <= '0;
      hit_valid    <= 1'b0;
      hit_beat     <= '0;
      retire_valid <= 1'b0;
      retire       <= '0;
      drain_valid  <= 1'b0;
      drain_slot   <= '0;
      acc_ready    <= 1'b0;
      clear_state();
    end else begin
      bit found;
      bit opened;
      opened = 1'b0;
      cycle <= cycle + 1;
      bag_valid <= 1'b0;

      // handshakes of this edge
      if (port_valid && port_ready) begin
        port_valid <= 1'b0;
        beats_sent++;
        if (take_count == 0) take_first = cycle;
        take_last = cycle;
        take_count++;
        if (speed_measure) speed_beats++;
        last_progress = cycle;
      end
      if (hit_valid && hit_ready) begin
        hit_valid <= 1'b0;
        beats_sent++;
        last_progress = cycle;
      end
      if (retire_valid && retire_ready) retire_valid <= 1'b0;
      if (delivered_valid) delivered_count++;
      if (head_valid) begin
        if (bags[head.slot] == null || !bags[head.slot].ordered)
          fail($sformatf("head update on slot %0d", head.slot));
        if (int'(head.seq) < bags[head.slot].fetch_head || int'(head.seq) > bags[head.slot].rows)
          fail($sformatf("slot %0d head moved from %0d to %0d", head.slot,
                         bags[head.slot].fetch_head, head.seq));
        bags[head.slot].fetch_head = int'(head.seq);
      end
      if (window_release_valid) begin
        row_credit++;
        beat_credit += int'(window_release_beats);
        reserved_rows--;
        if (reserved_rows < 0 || row_credit > int'(Cfg.window_rows) ||
            beat_credit > int'(Cfg.window_beats))
          fail("window released more than was reserved");
      end
      if (done_valid) begin
        bag_model model;
        model = bags[done.slot];
        if (model == null || model.done_seen)
          fail($sformatf("unexpected done on slot %0d", done.slot));
        if (int'(done.rows) != model.counted) begin
          fail($sformatf("slot %0d counted %0d rows, want %0d", done.slot, done.rows, model.counted
               ));
        end
        if (done.error != model.error) fail($sformatf("slot %0d error flag", done.slot));
        model.done_seen = 1'b1;
        drain_queue.push_back(done.slot);
      end
      if (drain_valid && drain_ready) begin
        drain_valid <= 1'b0;
        draining.push_back(drain_slot);
      end
      if (acc_valid && acc_ready) begin
        bag_model model;
        if (draining.size() == 0) fail("acc beat without a drain");
        model = bags[draining[0]];
        check_vector(model, drain_beat, acc);
        drain_beat++;
        if (acc.last != (drain_beat == (model.dim + 15) / 16)) fail("acc last flag");
        if (acc.last) begin
          bags[draining.pop_front()] = null;
          drain_beat = 0;
          bags_checked++;
          last_progress = cycle;
          if (drain_vectors == 0) drain_first = cycle;
          drain_last = cycle;
          drain_vectors++;
        end
      end

      // new bags
      if (generate_on && ($urandom % (speed_mode ? 4 : 6) == 0 || force_open)) begin
        int open_count;
        int free[$];
        open_count = 0;
        free.delete();
        foreach (bags[i]) begin
          if (bags[i] == null) free.push_back(i);
          else open_count++;
        end
        if (free.size() != 0 && open_count < open_limit &&
            port_streams.size() + hit_streams.size() < (speed_mode ? 400 : 60)) begin
          open_bag(slot_t'(free[$urandom%free.size()]));
          opened = 1'b1;
          bag_valid <= 1'b1;
          bag <= bag_next;
        end
        force_open = 1'b0;
      end

      issue_ordered();

      // next port and hit beats
      if ((!port_valid || port_ready) && $urandom % 100 < port_busy_percent) begin
        pipe_beat_t beat;
        beat = next_beat(port_streams,
                         speed_mode || directed_mode || (lone_mode && !lone_interleave), found);
        if (found) begin
          port_valid <= 1'b1;
          port_beat  <= beat;
        end
      end
      if ((!hit_valid || hit_ready) && $urandom % 100 < hit_busy_percent) begin
        pipe_beat_t beat;
        beat = next_beat(hit_streams, 1'b0, found);
        if (found) begin
          hit_valid <= 1'b1;
          hit_beat  <= beat;
        end
      end
      if ((!retire_valid || retire_ready) && retire_queue.size() != 0 && !opened &&
          $urandom % 4 == 0) begin
        retire_valid <= 1'b1;
        retire       <= retire_queue.pop_front();
      end
      if ((!drain_valid || drain_ready) && drain_queue.size() != 0 && !drain_hold &&
          (drain_eager || (draining.size() == 0 && !drain_valid && $urandom % 3 == 0))) begin
        drain_valid <= 1'b1;
        drain_slot  <= drain_queue.pop_front();
      end
      acc_ready <= $urandom % 100 < acc_ready_percent;

      if (cycle - last_progress > WatchdogCycles) fail("no progress");
    end
  end

  function automatic int row_key(input slot_t slot, input seq_t seq);
    return int'(slot) * 65536 + int'(seq);
  endfunction

  // A write of a row whose stored beats have all drained finds the row's last buffer free or
  // reused. It counts as a stale link when that buffer now holds a beat of another row that
  // already has a later beat linked behind it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (window_held[i]) window_held[i] = 1'b0;
      window_tail.delete();
      window_written.delete();
      window_drained.delete();
    end else begin
      int drain_key;
      int key;
      int tail;
      bit drain_now;
      drain_now = dut.u_window.drain_fire;
      drain_key = drain_now ? window_owner[int'(dut.u_window.drain_ptr)] : -1;
      if (dut.u_window.write_fire) begin
        key = row_key(dut.u_window.write_beat.slot, dut.u_window.write_beat.seq);
        if (dut.u_window.write_beat.beat == '0) begin
          window_written[key] = 0;
          window_drained[key] = 0;
        end else if (window_written[key] == window_drained[key] + int'(drain_key == key)) begin
          tail = window_tail[key];
          if (window_held[tail] && !(drain_now && int'(dut.u_window.drain_ptr) == tail) &&
              window_owner[tail] != key && window_tail[window_owner[tail]] != tail) begin
            stale_links++;
          end
        end
      end
      if (drain_now) begin
        window_held[int'(dut.u_window.drain_ptr)] = 1'b0;
        if (window_drained.exists(drain_key)) window_drained[drain_key]++;
      end
      if (dut.u_window.write_fire) begin
        window_held[int'(dut.u_window.write_ptr)] = 1'b1;
        window_owner[int'(dut.u_window.write_ptr)] = key;
        window_tail[key] = int'(dut.u_window.write_ptr);
        window_written[key]++;
      end
    end
  end

  function automatic int open_bags();
    int count;
    count = 0;
    foreach (bags[i]) if (bags[i] != null) count++;
    return count;
  endfunction

  // every bag done and drained
  task automatic wait_idle();
    while (open_bags() != 0 || port_streams.size() + hit_streams.size() + retire_queue.size() != 0)
    begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (row_credit != int'(Cfg.window_rows) || beat_credit != int'(Cfg.window_beats)) begin
      fail($sformatf("window credits %0d rows and %0d beats at the end", row_credit, beat_credit));
    end
  endtask

  // BF16 rows of dimension 128, many bags, no backpressure
  task automatic measure_speed(input string label, input real target);
    speed_beats = 0;
    speed_mode = 1'b1;
    port_busy_percent = 100;
    hit_busy_percent = 0;
    acc_ready_percent = 100;
    generate_on = 1'b1;
    repeat (1000) @(posedge clk);
    speed_measure = 1'b1;
    speed_start   = cycle;
    repeat (SpeedCycles) @(posedge clk);
    speed_measure = 1'b0;
    generate_on   = 1'b0;
    wait_idle();
    $display("port beats per cycle, BF16 dim 128, %s: %0.3f", label,
             real'(speed_beats) / real'(SpeedCycles));
    if (real'(speed_beats) / real'(SpeedCycles) < target)
      fail($sformatf("%s throughput below %0.2f beats per cycle", label, target));
  endtask

  // One bag alone on the pipe, its rows offered one beat a cycle, either row
  // by row or with the beats of all its rows mixed at random. The port must
  // take an arrival-order bag at the requirement's share of cycles.
  task automatic run_lone_bag(input int dim, input pool_mode_e pool, input bit ordered,
                              input int rows, input bit interleave, input bit measure);
    int  opened_before;
    real rate;
    lone_mode = 1'b1;
    lone_dim = dim;
    lone_pool = pool;
    lone_ordered = ordered;
    lone_rows = rows;
    lone_interleave = interleave;
    port_busy_percent = 100;
    hit_busy_percent = 0;
    acc_ready_percent = 100;
    open_limit = 1;
    take_count = 0;
    opened_before = bags_opened;
    generate_on = 1'b1;
    force_open = 1'b1;
    while (bags_opened == opened_before) @(posedge clk);
    generate_on = 1'b0;
    wait_idle();
    lone_mode = 1'b0;
    if (take_count != rows * int'(row_data_beats(FmtBf16, dim_t'(dim))))
      fail($sformatf("lone bag took %0d beats", take_count));
    rate = real'(take_count - 1) / real'(take_last - take_first);
    $display("lone bag, BF16 dim %0d, pool %0d, %s, %s: %0.3f beats per cycle", dim, pool,
             ordered ? "index order" : "arrival order", interleave ? "rows mixed" : "row by row",
             rate);
    if (measure && rate < ArrivalTarget)
      fail($sformatf("lone bag of dim %0d taken at %0.3f beats per cycle", dim, rate));
  endtask

  // every slot done, then drained back to back
  task automatic drain_back_to_back(input string label, input real target);
    small_mode = !burst_mode;
    drain_hold = 1'b1;
    open_limit = Slots;
    port_busy_percent = 100;
    hit_busy_percent = 0;
    acc_ready_percent = 100;
    generate_on = 1'b1;
    while (drain_queue.size() != Slots) @(posedge clk);
    generate_on = 1'b0;
    drain_vectors = 0;
    drain_eager = 1'b1;
    drain_hold = 1'b0;
    wait_idle();
    small_mode  = 1'b0;
    drain_eager = 1'b0;
    $display("vectors per cycle, %s back to back: %0.3f", label,
             real'(drain_vectors - 1) / real'(drain_last - drain_first));
    if (drain_vectors != Slots) fail($sformatf("drained %0d vectors of %0d", drain_vectors, Slots));
    if (real'(drain_vectors - 1) / real'(drain_last - drain_first) < target)
      fail($sformatf("%s drains are not back to back", label));
  endtask

  // one index-order BF16 bag, opened alone
  task automatic open_directed(input int dim, input int rows, output bag_model model);
    int opened_before;
    lone_mode = 1'b1;
    lone_ordered = 1'b1;
    lone_pool = PoolSum;
    lone_dim = dim;
    lone_rows = rows;
    open_limit = open_bags() + 1;
    opened_before = bags_opened;
    generate_on = 1'b1;
    force_open = 1'b1;
    while (bags_opened == opened_before) @(posedge clk);
    generate_on = 1'b0;
    lone_mode = 1'b0;
    model = bags[opened_slot];
  endtask

  // every row of a directed bag at once, the head row without window space
  function automatic void issue_directed(input bag_model model, ref row_stream rows[$]);
    rows.delete();
    while (model.items.size() != 0) begin
      issue_item item;
      bit reserve;
      item = model.items.pop_front();
      reserve = item.seq != model.fetch_head;
      if (reserve) begin
        if (row_credit < 1 || beat_credit < model.beats) fail("directed bag exceeds the window");
        row_credit--;
        beat_credit -= model.beats;
        reserved_rows++;
      end
      foreach (item.stream.beats[b]) item.stream.beats[b].reserved = reserve;
      rows.push_back(item.stream);
    end
  endfunction

  function automatic void send_beats(input row_stream row, input int first, input int count);
    row_stream piece;
    piece = new();
    piece.start = cycle;
    for (int b = first; b < first + count; b++) piece.beats.push_back(row.beats[b]);
    port_streams.push_back(piece);
  endfunction

  task automatic wait_stored(input slot_t slot, input int seq, input int written, input int drained,
                             input string what);
    int key;
    longint unsigned start;
    key   = row_key(slot, seq_t'(seq));
    start = cycle;
    while (window_written[key] != written || window_drained[key] != drained) begin
      if (cycle - start > 2000)
        fail($sformatf("%s: slot %0d row %0d not in the window", what, slot, seq));
      @(posedge clk);
    end
  endtask

  task automatic wait_closed(input bag_model model, input string what);
    longint unsigned start;
    start = cycle;
    while (bags[model.slot] == model) begin
      if (cycle - start > 20000) fail($sformatf("%s: slot %0d not drained", what, model.slot));
      @(posedge clk);
    end
  endtask

  // The split row drains its first beats once its bag's head reaches it, which frees its last
  // buffer. Filler bags whose head row is held back then fill the window until one of their rows
  // has a beat in that buffer with a later beat linked behind it, and only then do the split
  // row's late beats arrive.
  task automatic run_split_row(input int round);
    bag_model split;
    bag_model filler;
    bag_model held;
    row_stream split_rows[$];
    row_stream filler_rows[$];
    row_stream held_head;
    int split_key;
    int early;
    int buffer;
    int links_before;
    open_directed(round % 2 == 0 ? 128 : 192, 2, split);
    issue_directed(split, split_rows);
    early = random_range(1, split.beats - 1);
    send_beats(split_rows[1], 0, early);
    wait_stored(split.slot, 1, early, 0, "first beats");
    send_beats(split_rows[0], 0, split.beats);
    wait_stored(split.slot, 1, early, early, "first beats drained");
    split_key = row_key(split.slot, 1);
    buffer = window_tail[split_key];

    held = null;
    for (int attempt = 0; attempt < SplitFillers && held == null; attempt++) begin
      int dim;
      int beats;
      int rows;
      int owner;
      dim   = 32 * random_range(2, 6);
      beats = int'(row_data_beats(FmtBf16, dim_t'(dim)));
      rows  = random_range(4, row_credit < beat_credit / beats ? row_credit : beat_credit / beats);
      open_directed(dim, rows + 1, filler);
      issue_directed(filler, filler_rows);
      for (int r = 1; r <= rows; r++) send_beats(filler_rows[r], 0, beats);
      wait_stored(filler.slot, rows, beats, 0, "filler rows");
      owner = window_owner[buffer];
      if (window_held[buffer] && owner != split_key && window_tail[owner] != buffer) begin
        held = filler;
        held_head = filler_rows[0];
      end else begin
        send_beats(filler_rows[0], 0, beats);
        wait_closed(filler, "filler bag");
      end
    end
    if (held == null) fail($sformatf("round %0d: no filler row reused buffer %0d", round, buffer));

    links_before = stale_links;
    send_beats(split_rows[1], early, split.beats - early);
    wait_closed(split, "split bag");
    if (stale_links == links_before)
      fail($sformatf("round %0d: the late beats met no reused buffer", round));
    send_beats(held_head, 0, held.beats);
    wait_closed(held, "held filler bag");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    cycle = 0;
    last_progress = 0;
    generate_on = 1'b0;
    speed_mode = 1'b0;
    small_mode = 1'b0;
    lone_mode = 1'b0;
    lone_interleave = 1'b0;
    lone_ordered = 1'b0;
    lone_pool = PoolSum;
    lone_dim = 128;
    lone_rows = 0;
    directed_mode = 1'b0;
    stale_links = 0;
    burst_mode = 1'b0;
    take_count = 0;
    take_first = 0;
    take_last = 0;
    drain_hold = 1'b0;
    drain_eager = 1'b0;
    drain_vectors = 0;
    port_busy_percent = 70;
    hit_busy_percent = 50;
    acc_ready_percent = 70;
    ordered_percent = 50;
    latency_low = 2;
    latency_high = 60;
    open_limit = 24;
    clear_state();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // random traffic with a reset in the middle
    generate_on = 1'b1;
    while (bags_opened < RandomBags / 2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    force_open = 1'b1;
    rst_n = 1'b1;
    @(posedge clk);
    while (bags_opened < RandomBags) @(posedge clk);
    generate_on = 1'b0;
    wait_idle();
    if (delivered_count != rows_sent) begin
      fail($sformatf("delivered %0d rows of %0d", delivered_count, rows_sent));
    end
    if (poisoned_empty == 0) fail("no empty bag poisoned at dispatch");

    // throughput in arrival order, then in index order with rows returning
    // after a random latency and in random order
    ordered_percent = 0;
    open_limit = 16;
    measure_speed("arrival order", ArrivalTarget);
    ordered_percent = 100;
    open_limit = 48;
    latency_low = 20;
    latency_high = 300;
    measure_speed("index order", 0.75);

    // one-beat vectors drain at one a cycle, and a vector of BF16 dim 128
    // whose rows met at the input reads up to four copies of each of its
    // eight words
    drain_back_to_back("one-beat vectors", DrainTarget);
    burst_mode = 1'b1;
    drain_back_to_back("eight-row BF16 dim 128 vectors", DrainTarget / 32.0);
    burst_mode   = 1'b0;

    // lone bags: throughput of BF16 dim 128, then every dimension class and
    // pooling mode against the references, in both orders
    latency_low  = 2;
    latency_high = 60;
    run_lone_bag(128, PoolSum, 1'b0, 1024, 1'b0, 1'b1);
    run_lone_bag(128, PoolSum, 1'b0, 1024, 1'b1, 1'b1);
    foreach (LoneDims[d]) begin
      run_lone_bag(LoneDims[d], PoolSum, 1'b0, 128, 1'b1, 1'b0);
      run_lone_bag(LoneDims[d], PoolMean, 1'b0, 96, 1'b0, 1'b0);
      run_lone_bag(LoneDims[d], PoolMax, 1'b0, 96, 1'b1, 1'b0);
      run_lone_bag(LoneDims[d], PoolWsum, 1'b0, 96, 1'b1, 1'b0);
      run_lone_bag(LoneDims[d], PoolSum, 1'b1, 64, 1'b0, 1'b0);
      run_lone_bag(LoneDims[d], PoolMax, 1'b1, 32, 1'b0, 1'b0);
    end

    // late beats of index-order rows after their last buffer went to another row
    directed_mode = 1'b1;
    port_busy_percent = 100;
    hit_busy_percent = 0;
    stale_links = 0;
    for (int round = 0; round < SplitRounds; round++) run_split_row(round);
    wait_idle();
    directed_mode = 1'b0;
    $display("late beats met %0d reused buffers", stale_links);

    $display("bags checked %0d, beats %0d", bags_checked, beats_sent);
    if (errors != 0) fail($sformatf("%0d element mismatches", errors));
    $display("PASS tb_mrb_pool");
    $finish;
  end

endmodule

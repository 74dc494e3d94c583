module tb_mrb_optim;
  import mrb_pkg::*;

  import "DPI-C" function void mrb_ref_optim_row(
    input int adagrad,
    input int fmt,
    input int dim,
    input int unsigned lr,
    input int unsigned eps,
    input int unsigned seed,
    input int unsigned row,
    input int unsigned state,
    input int unsigned grad[MaxDim],
    input byte unsigned row_in[4*MaxDim],
    output byte unsigned row_out[4*MaxDim],
    output int unsigned state_out
  );

  localparam mrb_cfg_t Cfg = MrbTrainCfg;
  localparam int NumTables = 4;
  localparam int CycleLimit = 2000000;
  localparam int RateRows = 1000;
  localparam longint TableBase = 64'h10_0000_0000;
  localparam longint TableSpan = 64'h1_0000_0000;
  localparam longint StateBase = 64'h20_0000_0000;

  logic clk;
  logic rst_n;

  logic bag_valid;
  bag_ctx_t bag;
  logic grad_valid;
  grad_vec_t grad;
  logic grad_ready;
  logic grad_beat_valid;
  acc_beat_t grad_beat;
  logic grad_beat_ready;
  logic lock_valid;
  opt_lock_cmd_t lock;
  logic lock_ready;
  logic lock_ack_valid;
  opt_lock_ack_t lock_ack;
  logic [NumPorts-1:0] read_valid;
  opt_read_t [NumPorts-1:0] read;
  logic [NumPorts-1:0] read_ready;
  logic [NumPorts-1:0] beat_valid;
  opt_beat_t [NumPorts-1:0] beat;
  logic [NumPorts-1:0] row_run_valid;
  write_run_t [NumPorts-1:0] row_run;
  logic [NumPorts-1:0] row_run_ready;
  logic [NumPorts-1:0] row_beat_valid;
  write_beat_t [NumPorts-1:0] row_beat;
  logic [NumPorts-1:0] row_beat_ready;
  logic [NumPorts-1:0] row_done_valid;
  write_done_t [NumPorts-1:0] row_done;
  logic [NumPorts-1:0] state_run_valid;
  write_run_t [NumPorts-1:0] state_run;
  logic [NumPorts-1:0] state_run_ready;
  logic [NumPorts-1:0] state_beat_valid;
  write_beat_t [NumPorts-1:0] state_beat;
  logic [NumPorts-1:0] state_beat_ready;
  logic [NumPorts-1:0] state_done_valid;
  write_done_t [NumPorts-1:0] state_done;
  logic grad_done_valid;
  grad_done_t grad_done;
  logic count_release_valid;
  count_idx_t count_release_idx;
  logic credit_valid;
  opt_credit_t credit;

  mrb_optim #(
      .Cfg(Cfg)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .bag_valid          (bag_valid),
      .bag                (bag),
      .grad_valid         (grad_valid),
      .grad               (grad),
      .grad_ready         (grad_ready),
      .grad_beat_valid    (grad_beat_valid),
      .grad_beat          (grad_beat),
      .grad_beat_ready    (grad_beat_ready),
      .lock_valid         (lock_valid),
      .lock               (lock),
      .lock_ready         (lock_ready),
      .lock_ack_valid     (lock_ack_valid),
      .lock_ack           (lock_ack),
      .read_valid         (read_valid),
      .read               (read),
      .read_ready         (read_ready),
      .beat_valid         (beat_valid),
      .beat               (beat),
      .row_run_valid      (row_run_valid),
      .row_run            (row_run),
      .row_run_ready      (row_run_ready),
      .row_beat_valid     (row_beat_valid),
      .row_beat           (row_beat),
      .row_beat_ready     (row_beat_ready),
      .row_done_valid     (row_done_valid),
      .row_done           (row_done),
      .state_run_valid    (state_run_valid),
      .state_run          (state_run),
      .state_run_ready    (state_run_ready),
      .state_beat_valid   (state_beat_valid),
      .state_beat         (state_beat),
      .state_beat_ready   (state_beat_ready),
      .state_done_valid   (state_done_valid),
      .state_done         (state_done),
      .grad_done_valid    (grad_done_valid),
      .grad_done          (grad_done),
      .count_release_valid(count_release_valid),
      .count_release_idx  (count_release_idx),
      .credit_valid       (credit_valid),
      .credit             (credit)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // one gradient bag as the pool side dispatched it
  typedef struct {
    bag_ctx_t    ctx;
    row_fmt_e    fmt;
    int unsigned values[MaxDim];
    logic        vector_error;
    logic        expect_error;
    logic        done;
    int          ticket;
    byte unsigned new_row[4*MaxDim];
    int unsigned new_state;
    logic        row_checked;
    logic        state_checked;
    logic        read_error;
    int          hot_row;
  } grad_bag_t;

  typedef struct {
    int     ticket;
    logic   state;
    longint addr;
    int     beats;
    int     sent;
    int     due;
    int     error_beat;
  } read_job_t;

  typedef struct {
    int     ticket;
    longint addr;
    int     beats;
    int     got;
    logic   error;
    int     due;
    logic   complete;
  } write_job_t;

  grad_bag_t bags[int];
  int pending[$];
  int slot_owner[NumPorts][MaxSlotsPerPipe];
  int ticket_bag[int];
  logic ticket_locked[int];
  int key_waiters[longint][$];
  int key_holder[longint];
  int lock_waiters[longint][$];
  int ack_due[$];
  opt_lock_ack_t ack_queue[$];
  read_job_t reads[NumPorts][$];
  write_job_t row_writes[NumPorts][$];
  write_job_t state_writes[NumPorts][$];
  byte unsigned memory[longint];
  row_fmt_e table_fmt[NumTables];
  dim_t table_dim[NumTables];
  logic [NumTables-1:0] table_adagrad;

  int seed;
  int cycle;
  int next_bag;
  int bags_done;
  int errors_seen;
  int rows_checked;
  int latency;
  int p_ready;
  int p_grad;
  int p_read_error;
  int p_write_error;
  int p_skip;
  int lock_delay;
  int row_pool;
  int first_cycle;
  int last_done_cycle;
  int serial_headers;
  int first_done_cycle;
  int rate_done;
  longint held_sum;

  // one row whose lock acknowledge is held until other rows have completed
  int force_row;
  longint hold_key;
  int hold_ticket;
  int hold_after;
  int hold_done;
  int hold_last_cycle;

  // mrb_rowlock takes the optimizer's locks in order and places one a cycle while the
  // optimizer holds fewer than its share
  localparam int LockShare = 96;
  int lock_share;
  typedef struct {
    int     ticket;
    longint key;
  } lock_entry_t;
  lock_entry_t lock_intake[$];
  int lock_placed;
  logic row_open[longint];

  // hot rows of table 0: their grants are held while more of their updates than the lock
  // share wait in the optimizer and other rows complete
  localparam int HotHeaders = 150;
  localparam int HotInside = 104;
  localparam int HotOthers = 2 * Cfg.optim_rows;
  int hot_rows[$];
  int hot_sent[int];
  int hot_open[int];
  int hot_limit;
  int hot_inside;
  int hot_peak;
  logic hot_hold;
  logic hot_full;
  int hot_held[$];
  int hot_others;
  int hot_last_cycle;

  function automatic logic hot_key(longint key);
    foreach (hot_rows[i]) if (key == key_of(table_t'(0), row_t'(hot_rows[i]))) return 1'b1;
    return 1'b0;
  endfunction

  // a new update of a row allocated in the cycle its one live update sends the release
  int race_hits;
  always @(posedge clk) begin
    if (rst_n && dut.u_lock.new_valid_q && dut.u_lock.release_out &&
        dut.u_lock.tail_hit[dut.u_lock.release_stage_ticket_q])
      race_hits++;
  end

  // the cycle a ticket's write is acknowledged, or -1 while it is still open
  function automatic int write_due(int ticket, logic is_state);
    for (int p = 0; p < NumPorts; p++) begin
      if (is_state) begin
        foreach (state_writes[p][i]) if (state_writes[p][i].ticket == ticket && state_writes[p][i].complete) return state_writes[p][i].due;
      end else begin
        foreach (row_writes[p][i]) if (row_writes[p][i].ticket == ticket && row_writes[p][i].complete) return row_writes[p][i].due;
      end
    end
    return -1;
  endfunction

  // two updates of one row, the second header sent at an offset from the acknowledge of the
  // first one's writes
  task automatic release_race(int offset);
    int first;
    int second;
    int row_due;
    int state_due;
    int guard;
    force_row = 0;
    dispatch();
    first = next_bag - 1;
    send_header();
    send_beats();
    force_row = 0;
    dispatch();
    second = next_bag - 1;
    row_due = -1;
    state_due = bags[first].ctx.optimizer == OptAdagrad ? -1 : 0;
    guard = 0;
    while (row_due < 0 || state_due < 0) begin
      @(negedge clk);
      if (row_due < 0) row_due = write_due(bags[first].ticket, 1'b0);
      if (state_due < 0) state_due = write_due(bags[first].ticket, 1'b1);
      guard++;
      if (guard > 20000) fail("the first update of a row never wrote");
    end
    while (cycle < row_due + offset || cycle < state_due + offset) @(negedge clk);
    send_header();
    send_beats();
    guard = 0;
    while (!bags[first].done || !bags[second].done) begin
      @(negedge clk);
      guard++;
      if (guard > 20000) fail("two updates of one row never completed");
    end
  endtask

  function automatic int hot_left();
    int count;
    count = 0;
    foreach (hot_rows[i]) count += HotHeaders / hot_rows.size() - hot_sent[hot_rows[i]];
    return count;
  endfunction

  // a hot row with updates left and room for one more in the optimizer, or -1
  function automatic int hot_pick();
    int first;
    if (hot_rows.size() == 0 || $urandom_range(99) >= (hot_hold ? 50 : 75)) return -1;
    first = $urandom_range(hot_rows.size() - 1);
    for (int i = 0; i < hot_rows.size(); i++) begin
      int row;
      row = hot_rows[(first + i) % hot_rows.size()];
      if (hot_sent[row] < HotHeaders / hot_rows.size() && hot_open[row] < hot_limit) return row;
    end
    return -1;
  endfunction

  task automatic fail(string reason);
    $display("FAIL tb_mrb_optim: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  function automatic byte unsigned mem_read(longint addr);
    logic [63:0] hash;
    if (memory.exists(addr)) return memory[addr];
    hash = 64'(addr) * 64'h9e37_79b9_7f4a_7c15;
    return hash[47:40];
  endfunction

  function automatic longint key_of(table_t table_id, row_t row);
    return (longint'(table_id) << 32) | longint'(row);
  endfunction

  function automatic longint row_addr_of(int table_id, int row);
    return TableBase + longint'(table_id) * TableSpan +
        longint'(row) * longint'(((row_data_bytes(table_fmt[table_id], table_dim[table_id]) + 63) / 64 + 1) * 64);
  endfunction

  // the header names the FP32 gradient entries in fmt and the table's rows in out_fmt
  function automatic out_fmt_e out_fmt_of_row(row_fmt_e fmt);
    case (fmt)
      FmtBf16: return OutBf16;
      FmtFp16: return OutFp16;
      default: return OutFp32;
    endcase
  endfunction

  // a float value of moderate size, now and then a special one
  function automatic int unsigned random_value();
    case ($urandom_range(19))
      0: return 32'h0000_0000;
      1: return 32'h8000_0000;
      2: return 32'h7f80_0000;
      3: return 32'h0000_0001 + $urandom_range(1000);
      default: return {1'($urandom), 8'($urandom_range(140, 100)), 23'($urandom)};
    endcase
  endfunction

  task automatic new_tables();
    for (int t = 0; t < NumTables; t++) begin
      table_fmt[t] = row_fmt_e'($urandom_range(2));
      table_dim[t] = dim_t'(8 * (1 + $urandom_range(63)));
      table_adagrad[t] = $urandom_range(2) != 0;
    end
  endtask

  // dispatch one gradient bag into a free slot
  task automatic dispatch();
    grad_bag_t entry;
    int pipe;
    int slot;
    int table_id;
    int row;
    int hot;
    logic forced;
    hot = hot_pick();
    pipe = hot >= 0 ? hot_sent[hot] % 2 : $urandom_range(1);
    slot = -1;
    for (int s = 0; s < MaxSlotsPerPipe; s++) if (slot < 0 && slot_owner[pipe][s] < 0) slot = s;
    if (slot < 0) begin
      @(negedge clk);
      return;
    end
    table_id = $urandom_range(NumTables - 1);
    row = $urandom_range(row_pool - 1);
    forced = force_row >= 0;
    if (forced) begin
      table_id = 0;
      row = force_row;
      force_row = -1;
    end
    if (hot >= 0) begin
      table_id = 0;
      row = hot;
      hot_sent[hot]++;
      hot_open[hot]++;
    end
    entry.ctx = '0;
    entry.ctx.queue_id = queue_t'($urandom());
    entry.ctx.pipe = 1'(pipe);
    entry.ctx.slot = slot_t'(slot);
    entry.ctx.job = job_id_t'($urandom());
    entry.ctx.bag = bag_idx_t'(next_bag);
    entry.fmt = table_fmt[table_id];
    entry.ctx.fmt = FmtFp32;
    entry.ctx.out_fmt = out_fmt_of_row(table_fmt[table_id]);
    entry.ctx.pool = PoolWsum;
    entry.ctx.order = OrderDeterministic;
    entry.ctx.dim = table_dim[table_id];
    entry.ctx.grad = 1'b1;
    entry.ctx.count_idx = count_idx_t'($urandom_range(319));
    entry.ctx.table_id = table_t'(table_id);
    entry.ctx.target_addr = addr_t'(row_addr_of(table_id, row));
    entry.ctx.grad_row = row_t'(row);
    entry.ctx.grad_skip = $urandom_range(99) < p_skip;
    // a bag poisoned at dispatch whose header comes without the error flag is still skipped
    entry.ctx.poisoned = $urandom_range(99) < p_skip;
    entry.ctx.state_addr = addr_t'(StateBase + longint'(table_id) * TableSpan + 4 * longint'(row));
    entry.ctx.optimizer = table_adagrad[table_id] ? OptAdagrad : OptSgd;
    entry.ctx.learning_rate = {1'b0, 8'($urandom_range(125, 115)), 23'($urandom)};
    entry.ctx.epsilon = {1'b0, 8'($urandom_range(110, 100)), 23'($urandom)};
    entry.ctx.seed = $urandom();
    entry.vector_error = $urandom_range(99) < p_skip;
    if (forced || hot >= 0) begin
      entry.ctx.grad_skip = 1'b0;
      entry.ctx.poisoned = 1'b0;
      entry.vector_error = 1'b0;
    end
    for (int i = 0; i < MaxDim; i++) entry.values[i] = i < int'(entry.ctx.dim) ? random_value() : 0;
    entry.expect_error = entry.vector_error;
    entry.done = 1'b0;
    entry.ticket = -1;
    entry.row_checked = 1'b0;
    entry.state_checked = 1'b0;
    entry.read_error = 1'b0;
    entry.hot_row = hot;
    bags[next_bag] = entry;
    slot_owner[pipe][slot] = next_bag;
    bag_valid = 1'b1;
    bag = entry.ctx;
    @(negedge clk);
    bag_valid = 1'b0;
    pending.push_back(next_bag);
    next_bag++;
  endtask

  // mrb_out's credit: tickets and ring blocks of four beats free in the optimizer less the
  // headers sent, the gradient ring half of the optimizer beats and each row ring a quarter
  localparam int BlockBeats = 4;
  localparam int CreditTickets = Cfg.optim_rows;
  localparam int CreditGrad = Cfg.optim_beats / 2 / BlockBeats;
  localparam int CreditRow = Cfg.optim_beats / 4 / BlockBeats;
  int credit_tickets;
  int credit_grad;
  int credit_row[NumPorts];

  function automatic void credit_reset();
    credit_tickets = CreditTickets;
    credit_grad = CreditGrad;
    foreach (credit_row[p]) credit_row[p] = CreditRow;
  endfunction

  function automatic bit credit_full();
    return credit_tickets == CreditTickets && credit_grad == CreditGrad &&
        credit_row[0] == CreditRow && credit_row[1] == CreditRow;
  endfunction

  always @(posedge clk) begin
    if (rst_n && credit_valid) begin
      credit_tickets += int'(credit.tickets);
      credit_grad += int'(credit.grad);
      foreach (credit_row[p]) credit_row[p] += int'(credit.row[p]);
      if (credit_tickets > CreditTickets || credit_grad > CreditGrad || credit_row[0] > CreditRow ||
          credit_row[1] > CreditRow)
        fail($sformatf("credit returned beyond the optimizer's space: %0d tickets, %0d gradient blocks, %0d and %0d row blocks",
                       credit_tickets, credit_grad, credit_row[0], credit_row[1]));
    end
  end

  logic grad_ready_seen;
  logic beat_taken_seen;
  always @(posedge clk) begin
    grad_ready_seen <= grad_valid && grad_ready;
    beat_taken_seen <= grad_beat_valid && grad_beat_ready;
  end

  // headers and beats travel on their own channels, so the next header can be
  // offered while the beats of the last one flow
  int beat_queue[$];
  logic beats_active;
  logic header_active;

  task automatic send_header();
    int id;
    int need_grad;
    int need_row;
    int pipe;
    id = pending.pop_front();
    header_active = 1'b1;
    need_grad = ((int'(bags[id].ctx.dim) + 15) / 16 + BlockBeats - 1) / BlockBeats;
    need_row = ((int'(row_data_bytes(bags[id].fmt, bags[id].ctx.dim)) + 63) / 64 + BlockBeats - 1) / BlockBeats;
    pipe = int'(bags[id].ctx.pipe);
    while (credit_tickets == 0 || credit_grad < need_grad || credit_row[pipe] < need_row) @(negedge clk);
    credit_tickets--;
    credit_grad -= need_grad;
    credit_row[pipe] -= need_row;
    grad_valid = 1'b1;
    grad = '{pipe: bags[id].ctx.pipe, slot: bags[id].ctx.slot, error: bags[id].vector_error};
    do @(negedge clk); while (!grad_ready_seen);
    grad_valid = 1'b0;
    if (!bags[id].ctx.grad_skip && !bags[id].ctx.poisoned && !bags[id].vector_error) begin
      key_waiters[key_of(bags[id].ctx.table_id, bags[id].ctx.grad_row)].push_back(id);
    end
    if (bags[id].hot_row >= 0) begin
      hot_inside++;
      if (hot_inside > hot_peak) hot_peak = hot_inside;
    end
    beat_queue.push_back(id);
    header_active = 1'b0;
  endtask

  task automatic send_beats();
    int id;
    int beats;
    id = beat_queue.pop_front();
    beats_active = 1'b1;
    beats = (int'(bags[id].ctx.dim) + 15) / 16;
    for (int b = 0; b < beats; b++) begin
      while ($urandom_range(99) >= p_grad) @(negedge clk);
      grad_beat_valid = 1'b1;
      grad_beat.last = b == beats - 1;
      for (int i = 0; i < 16; i++) grad_beat.data[32*i+:32] = bags[id].values[16*b+i];
      if (16 * b + 16 > int'(bags[id].ctx.dim)) grad_beat.data[511:256] = {8{32'hdead_beef}};
      do @(negedge clk); while (!beat_taken_seen);
      grad_beat_valid = 1'b0;
    end
    slot_owner[bags[id].ctx.pipe][bags[id].ctx.slot] = -1;
    beats_active = 1'b0;
  endtask

  // expected row and state at the grant, from the memory as it is then
  task automatic compute_expected(int id);
    int unsigned grad_values[MaxDim];
    byte unsigned row_in[4*MaxDim];
    int unsigned state;
    longint row_addr;
    longint state_addr;
    int bytes;
    row_addr = longint'(bags[id].ctx.target_addr);
    state_addr = longint'(bags[id].ctx.state_addr);
    bytes = int'(row_data_bytes(bags[id].fmt, bags[id].ctx.dim));
    for (int i = 0; i < 4 * MaxDim; i++) row_in[i] = i < bytes ? mem_read(row_addr + i) : 8'h0;
    for (int i = 0; i < MaxDim; i++) grad_values[i] = bags[id].values[i];
    state = {mem_read(state_addr + 3), mem_read(state_addr + 2), mem_read(state_addr + 1), mem_read(state_addr)};
    mrb_ref_optim_row(bags[id].ctx.optimizer == OptAdagrad, int'(bags[id].fmt),
                      int'(bags[id].ctx.dim), bags[id].ctx.learning_rate, bags[id].ctx.epsilon,
                      bags[id].ctx.seed, bags[id].ctx.grad_row, state, grad_values, row_in,
                      bags[id].new_row, bags[id].new_state);
  endtask

  // lock side
  always @(negedge clk) begin
    if (rst_n) lock_ready <= $urandom_range(99) < p_ready;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      held_sum <= held_sum + longint'(ticket_bag.size());

      // lock commands
      if (lock_valid && lock_ready) begin
        longint key;
        key = key_of(lock.table_id, lock.row);
        if (lock.op == LockOpLock) begin
          int id;
          if (!key_waiters.exists(key) || key_waiters[key].size() == 0) fail($sformatf("lock of a row with no update: table %0d row %0d ticket %0d", lock.table_id, lock.row, lock.ticket));
          if (row_open.exists(key) && row_open[key]) begin
            fail($sformatf("second lock of table %0d row %0d before the release of the first (ticket %0d)",
                           lock.table_id, lock.row, lock.ticket));
          end
          row_open[key] = 1'b1;
          id = key_waiters[key].pop_front();
          if (ticket_bag.exists(int'(lock.ticket))) fail("ticket reused while in use");
          ticket_bag[int'(lock.ticket)] = id;
          bags[id].ticket = int'(lock.ticket);
          ticket_locked[int'(lock.ticket)] = 1'b0;
          lock_intake.push_back('{ticket: int'(lock.ticket), key: key});
        end else begin
          int id;
          if (!ticket_bag.exists(int'(lock.ticket))) fail("release of an unknown ticket");
          id = ticket_bag[int'(lock.ticket)];
          if (!ticket_locked[int'(lock.ticket)]) fail("release before the lock acknowledge");
          if (!bags[id].read_error && (!bags[id].row_checked ||
              (bags[id].ctx.optimizer == OptAdagrad && !bags[id].state_checked))) begin
            fail("release before both writes completed");
          end
          if (key_holder[key] != int'(lock.ticket)) fail("release by a ticket that does not hold the row");
          row_open[key] = 1'b0;
          ack_queue.push_back('{op: LockOpRelease, ticket: lock.ticket});
          ack_due.push_back(cycle + 1 + $urandom_range(10));
        end
      end

      // placement, in order and within the share
      if (lock_intake.size() != 0 && lock_placed < lock_share) begin
        lock_entry_t entry;
        entry = lock_intake.pop_front();
        lock_placed++;
        if (!key_holder.exists(entry.key)) key_holder[entry.key] = -1;
        if (key_holder[entry.key] == -1 && entry.key == hold_key && hold_ticket < 0) begin
          key_holder[entry.key] = entry.ticket;
          hold_ticket = entry.ticket;
          hold_done = 0;
          hold_last_cycle = cycle;
        end else if (key_holder[entry.key] == -1 && hot_hold && hot_key(entry.key)) begin
          key_holder[entry.key] = entry.ticket;
          hot_held.push_back(entry.ticket);
        end else if (key_holder[entry.key] == -1) begin
          key_holder[entry.key] = entry.ticket;
          ack_queue.push_back('{op: LockOpLock, ticket: opt_ticket_t'(entry.ticket)});
          ack_due.push_back(cycle + lock_delay);
        end else begin
          lock_waiters[entry.key].push_back(entry.ticket);
        end
      end
    end
  end

  // the held acknowledge goes out once enough other rows have completed behind it
  always @(negedge clk) begin
    if (rst_n && hold_ticket >= 0) begin
      if (hold_done >= hold_after) begin
        ack_queue.push_back('{op: LockOpLock, ticket: opt_ticket_t'(hold_ticket)});
        ack_due.push_back(cycle);
        hold_ticket = -1;
        hold_key = -1;
      end else if (cycle - hold_last_cycle > 20000) begin
        fail($sformatf("other rows stopped behind a held lock after %0d completions", hold_done));
      end
    end
  end

  // the hot grants go out once the optimizer has been full of hot updates and enough other
  // rows have completed since
  always @(negedge clk) begin
    if (rst_n && hot_hold) begin
      if (!hot_full && hot_inside == hot_limit * hot_rows.size()) begin
        hot_full = 1'b1;
        hot_others = 0;
      end
      if (hot_full && hot_others >= HotOthers) begin
        if (hot_held.size() != hot_rows.size()) fail($sformatf("%0d of %0d hot rows locked", hot_held.size(), hot_rows.size()));
        foreach (hot_held[i]) begin
          ack_queue.push_back('{op: LockOpLock, ticket: opt_ticket_t'(hot_held[i])});
          ack_due.push_back(cycle + i);
        end
        hot_held.delete();
        hot_hold = 1'b0;
      end else if (cycle - hot_last_cycle > 20000) begin
        fail($sformatf("other rows stopped behind %0d held rows with %0d of their updates in the optimizer, %0d locks placed, after %0d completions",
                       hot_rows.size(), hot_inside, lock_placed, hot_others));
      end
    end
  end

  // acknowledges, one per cycle, in due order
  always @(negedge clk) begin
    lock_ack_valid = 1'b0;
    if (rst_n && ack_queue.size() != 0 && ack_due[0] <= cycle) begin
      opt_lock_ack_t ack;
      longint key;
      int id;
      ack = ack_queue.pop_front();
      void'(ack_due.pop_front());
      lock_ack_valid = 1'b1;
      lock_ack = ack;
      id = ticket_bag[int'(ack.ticket)];
      key = key_of(bags[id].ctx.table_id, bags[id].ctx.grad_row);
      if (ack.op == LockOpLock) begin
        ticket_locked[int'(ack.ticket)] = 1'b1;
        compute_expected(id);
      end else begin
        ticket_bag.delete(int'(ack.ticket));
        lock_placed--;
        key_holder[key] = -1;
        if (lock_waiters.exists(key) && lock_waiters[key].size() != 0) begin
          int next;
          next = lock_waiters[key].pop_front();
          key_holder[key] = next;
          ack_queue.push_back('{op: LockOpLock, ticket: opt_ticket_t'(next)});
          ack_due.push_back(cycle + lock_delay);
        end
      end
    end
  end

  // memory ports
  always @(negedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      read_ready[p] = $urandom_range(99) < p_ready;
      row_run_ready[p] = $urandom_range(99) < p_ready;
      row_beat_ready[p] = $urandom_range(99) < p_ready;
      state_run_ready[p] = $urandom_range(99) < p_ready;
      state_beat_ready[p] = $urandom_range(99) < p_ready;
      beat_valid[p] = 1'b0;
      row_done_valid[p] = 1'b0;
      state_done_valid[p] = 1'b0;
      if (!rst_n) continue;

      // one read beat a cycle, from any read that is due, beats of one read in order
      begin
        int pick;
        pick = -1;
        foreach (reads[p][i]) if (pick < 0 && reads[p][i].due <= cycle && $urandom_range(2) != 0) pick = i;
        if (pick >= 0) begin
          read_job_t job;
          job = reads[p][pick];
          beat_valid[p] = 1'b1;
          beat[p].tag = {job.state, opt_ticket_t'(job.ticket)};
          beat[p].beat = beat_idx_t'(job.sent);
          beat[p].last = job.sent == job.beats - 1;
          beat[p].error = job.sent == job.error_beat;
          for (int b = 0; b < DataBytes; b++) beat[p].data[8*b+:8] = mem_read(job.addr + 64 * job.sent + b);
          if (job.sent == job.error_beat) bags[ticket_bag[job.ticket]].read_error = 1'b1;
          reads[p][pick].sent++;
          if (reads[p][pick].sent == job.beats) reads[p].delete(pick);
        end
      end

      // write completions
      foreach (row_writes[p][i]) begin
        if (row_writes[p][i].complete && row_writes[p][i].due <= cycle) begin
          row_done_valid[p] = 1'b1;
          row_done[p] = '{tag: write_tag_t'(row_writes[p][i].ticket), error: row_writes[p][i].error};
          bags[ticket_bag[row_writes[p][i].ticket]].row_checked = 1'b1;
          row_writes[p].delete(i);
          break;
        end
      end
      foreach (state_writes[p][i]) begin
        if (state_writes[p][i].complete && state_writes[p][i].due <= cycle) begin
          state_done_valid[p] = 1'b1;
          state_done[p] = '{tag: write_tag_t'(state_writes[p][i].ticket), error: state_writes[p][i].error};
          bags[ticket_bag[state_writes[p][i].ticket]].state_checked = 1'b1;
          state_writes[p].delete(i);
          break;
        end
      end
    end
  end

  // check one written beat against the expected row or state
  task automatic check_beat(int id, logic is_state, longint beat_addr, write_beat_t data);
    longint row_addr;
    longint state_addr;
    int bytes;
    row_addr = longint'(bags[id].ctx.target_addr);
    state_addr = longint'(bags[id].ctx.state_addr);
    bytes = int'(row_data_bytes(bags[id].fmt, bags[id].ctx.dim));
    if (bags[id].read_error) fail("write after a read error");
    for (int b = 0; b < DataBytes; b++) begin
      longint addr;
      byte unsigned expected;
      logic in_range;
      addr = beat_addr + b;
      if (is_state) begin
        in_range = addr >= state_addr && addr < state_addr + 4;
        expected = bags[id].new_state[8*(addr-state_addr)+:8];
      end else begin
        in_range = addr >= row_addr && addr < row_addr + bytes;
        expected = bags[id].new_row[addr-row_addr];
      end
      if (data.strb[b] != in_range) begin
        fail($sformatf("bag %0d %s byte %0d strobe %0b, expected %0b", id, is_state ? "state" : "row",
                       addr - (is_state ? state_addr : row_addr), data.strb[b], in_range));
      end
      if (in_range && data.data[8*b+:8] != expected) begin
        $display("optimizer %0d lr %h eps %h seed %h row %0d grad %h row bytes %h %h", bags[id].ctx.optimizer,
                 bags[id].ctx.learning_rate, bags[id].ctx.epsilon, bags[id].ctx.seed, bags[id].ctx.grad_row,
                 bags[id].values[(addr - row_addr) / 2], data.data[8*b+:8], data.data[8*(b^1)+:8]);
        fail($sformatf("bag %0d %s byte %0d is %h, expected %h (fmt %0d dim %0d)", id,
                       is_state ? "state" : "row", addr - (is_state ? state_addr : row_addr),
                       data.data[8*b+:8], expected, bags[id].fmt, bags[id].ctx.dim));
      end
      if (in_range) memory[addr] = data.data[8*b+:8];
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (read_valid[p] && read_ready[p]) begin
          read_job_t job;
          int id;
          job.ticket = int'(read[p].tag[OptTagWidth-2:0]);
          job.state = read[p].tag[OptTagWidth-1];
          if (!ticket_bag.exists(job.ticket) || !ticket_locked[job.ticket]) fail("read of a row not locked");
          id = ticket_bag[job.ticket];
          if (int'(bags[id].ctx.pipe) != p) fail("read on the wrong port");
          job.addr = longint'(read[p].addr);
          job.beats = int'(read[p].beats);
          if (job.state) begin
            if (job.addr != (longint'(bags[id].ctx.state_addr) & ~64'h3f) || job.beats != 1) fail("bad state read");
          end else begin
            if (job.addr != longint'(bags[id].ctx.target_addr) ||
                job.beats != int'(row_data_beats(bags[id].fmt, bags[id].ctx.dim))) fail("bad row read");
          end
          job.sent = 0;
          job.due = cycle + latency + $urandom_range(latency / 4);
          job.error_beat = $urandom_range(999) < p_read_error ? $urandom_range(job.beats - 1) : -1;
          reads[p].push_back(job);
        end
        if (row_run_valid[p] && row_run_ready[p]) begin
          write_job_t job;
          job.ticket = int'(row_run[p].tag);
          job.addr = longint'(row_run[p].addr);
          job.beats = int'(row_run[p].beats);
          job.got = 0;
          job.complete = 1'b0;
          job.error = $urandom_range(999) < p_write_error;
          if (!ticket_bag.exists(job.ticket)) fail("row write of an unknown ticket");
          if (job.addr != longint'(bags[ticket_bag[job.ticket]].ctx.target_addr)) fail("row write address");
          row_writes[p].push_back(job);
        end
        if (row_beat_valid[p] && row_beat_ready[p]) begin
          int w;
          w = -1;
          foreach (row_writes[p][i]) if (w < 0 && !row_writes[p][i].complete) w = i;
          if (w < 0) fail("row beat without a run");
          check_beat(ticket_bag[row_writes[p][w].ticket], 1'b0,
                     row_writes[p][w].addr + 64 * row_writes[p][w].got, row_beat[p]);
          row_writes[p][w].got++;
          if (row_beat[p].last != (row_writes[p][w].got == row_writes[p][w].beats)) fail("row beat last");
          if (row_writes[p][w].got == row_writes[p][w].beats) begin
            row_writes[p][w].complete = 1'b1;
            row_writes[p][w].due = cycle + latency;
            if (row_writes[p][w].error) bags[ticket_bag[row_writes[p][w].ticket]].expect_error = 1'b1;
          end
        end
        if (state_run_valid[p] && state_run_ready[p]) begin
          write_job_t job;
          job.ticket = int'(state_run[p].tag);
          job.addr = longint'(state_run[p].addr);
          job.beats = int'(state_run[p].beats);
          job.got = 0;
          job.complete = 1'b0;
          job.error = $urandom_range(999) < p_write_error;
          if (!ticket_bag.exists(job.ticket)) fail("state write of an unknown ticket");
          if (bags[ticket_bag[job.ticket]].ctx.optimizer != OptAdagrad) fail("state write under SGD");
          if (job.beats != 1) fail("state run length");
          state_writes[p].push_back(job);
        end
        if (state_beat_valid[p] && state_beat_ready[p]) begin
          int w;
          w = -1;
          foreach (state_writes[p][i]) if (w < 0 && !state_writes[p][i].complete) w = i;
          if (w < 0) fail("state beat without a run");
          check_beat(ticket_bag[state_writes[p][w].ticket], 1'b1, state_writes[p][w].addr, state_beat[p]);
          state_writes[p][w].complete = 1'b1;
          state_writes[p][w].due = cycle + latency;
          if (state_writes[p][w].error) bags[ticket_bag[state_writes[p][w].ticket]].expect_error = 1'b1;
        end
      end

      // completions
      if (grad_done_valid != count_release_valid) fail("grad_done without its count release");
      if (grad_done_valid) begin
        int id;
        id = int'(grad_done.bag);
        if (!bags.exists(id) || bags[id].done) fail("unexpected grad_done");
        if (grad_done.queue_id != bags[id].ctx.queue_id || grad_done.job != bags[id].ctx.job) fail("grad_done fields");
        if (count_release_idx != bags[id].ctx.count_idx) fail("count release index");
        if (grad_done.error != (bags[id].expect_error || bags[id].read_error)) begin
          fail($sformatf("bag %0d error %0b, expected %0b", id, grad_done.error,
                         bags[id].expect_error || bags[id].read_error));
        end
        if (!bags[id].ctx.grad_skip && !bags[id].ctx.poisoned && !bags[id].vector_error &&
            !bags[id].read_error &&
            (!bags[id].row_checked || (bags[id].ctx.optimizer == OptAdagrad && !bags[id].state_checked))) begin
          fail("grad_done before the writes completed");
        end
        bags[id].done = 1'b1;
        bags_done++;
        if (hold_ticket >= 0) begin
          hold_done++;
          hold_last_cycle = cycle;
        end
        if (bags[id].hot_row >= 0) begin
          hot_open[bags[id].hot_row]--;
          hot_inside--;
        end else if (hot_hold) begin
          hot_others++;
          hot_last_cycle = cycle;
        end
        errors_seen += grad_done.error;
        rows_checked += !grad_done.error && !bags[id].ctx.grad_skip && !bags[id].ctx.poisoned;
        last_done_cycle = cycle;
        if (rate_done == 0) first_done_cycle = cycle;
        rate_done++;
      end
    end
  end

  function automatic int open_bags();
    int count;
    count = 0;
    foreach (bags[id]) count += !bags[id].done;
    return count;
  endfunction

  task automatic feed(int count, int in_flight);
    int target;
    target = next_bag + count;
    fork
      begin
        while (next_bag < target) begin
          if (pending.size() < in_flight) dispatch();
          else @(negedge clk);
        end
      end
      begin
        while (next_bag < target || pending.size() != 0) begin
          if (pending.size() != 0 && (serial_headers == 0 || (beat_queue.size() == 0 && !beats_active))) send_header();
          else @(negedge clk);
        end
      end
      begin
        while (next_bag < target || pending.size() != 0 || header_active || beat_queue.size() != 0) begin
          if (beat_queue.size() != 0) send_beats();
          else @(negedge clk);
        end
      end
    join
  endtask

  task automatic run_bags(int count, int in_flight);
    int guard;
    feed(count, in_flight);
    guard = 0;
    while (open_bags() != 0) begin
      @(negedge clk);
      guard++;
      if (guard > 200000) fail($sformatf("%0d bags never completed", open_bags()));
    end

    // every ticket and ring block comes back once the rows have retired
    guard = 0;
    while (!credit_full()) begin
      @(negedge clk);
      guard++;
      if (guard > 1000)
        fail($sformatf("credit not returned: %0d tickets, %0d gradient blocks, %0d and %0d row blocks free",
                       credit_tickets, credit_grad, credit_row[0], credit_row[1]));
    end

    // and the optimizer holds nothing at idle
    if (int'(dut.free_tickets) != CreditTickets || int'(dut.grad_free_count) != CreditGrad ||
        int'(dut.row_free_count[0]) != CreditRow || int'(dut.row_free_count[1]) != CreditRow ||
        dut.busy_q != '0)
      fail($sformatf("optimizer not idle: %0d tickets, %0d gradient blocks, %0d and %0d row blocks free, busy %h",
                     dut.free_tickets, dut.grad_free_count, dut.row_free_count[0], dut.row_free_count[1],
                     dut.busy_q));
  endtask

  // reset in the middle of traffic: every model forgets its work, memory keeps its bytes
  task automatic reset_in_traffic(int after);
    fork
      feed(1000, 8);
      repeat (after) @(negedge clk);
    join_any
    disable fork;
    rst_n = 1'b0;
    bag_valid = 1'b0;
    grad_valid = 1'b0;
    grad_beat_valid = 1'b0;
    lock_ack_valid = 1'b0;
    bags.delete();
    pending.delete();
    beat_queue.delete();
    beats_active = 1'b0;
    header_active = 1'b0;
    ticket_bag.delete();
    ticket_locked.delete();
    key_waiters.delete();
    key_holder.delete();
    lock_waiters.delete();
    ack_due.delete();
    ack_queue.delete();
    hold_ticket = -1;
    hold_key = -1;
    force_row = -1;
    lock_intake.delete();
    lock_placed = 0;
    row_open.delete();
    for (int p = 0; p < NumPorts; p++) begin
      reads[p].delete();
      row_writes[p].delete();
      state_writes[p].delete();
      for (int s = 0; s < MaxSlotsPerPipe; s++) slot_owner[p][s] = -1;
    end
    credit_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    cycle = 0;
    next_bag = 0;
    bags_done = 0;
    errors_seen = 0;
    rows_checked = 0;
    serial_headers = 0;
    beats_active = 1'b0;
    header_active = 1'b0;
    bag_valid = 1'b0;
    bag = '0;
    grad_valid = 1'b0;
    grad = '0;
    grad_beat_valid = 1'b0;
    grad_beat = '0;
    lock_ack_valid = 1'b0;
    lock_ack = '0;
    for (int p = 0; p < NumPorts; p++) for (int s = 0; s < MaxSlotsPerPipe; s++) slot_owner[p][s] = -1;
    latency = 40;
    p_ready = 70;
    p_grad = 80;
    p_read_error = 10;
    p_write_error = 10;
    p_skip = 5;
    lock_delay = 20;
    row_pool = 8;
    force_row = -1;
    hold_key = -1;
    hold_ticket = -1;
    hold_after = 0;
    hold_done = 0;
    lock_placed = 0;
    lock_share = LockShare;
    hot_hold = 1'b0;
    hot_inside = 0;
    race_hits = 0;
    new_tables();
    credit_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // random formats, dimensions and optimizers, with rows shared between bags
    for (int round = 0; round < 6; round++) begin
      run_bags(60, 8);
      new_tables();
    end

    // 16-bit rows whose last beat is half full
    for (int t = 0; t < NumTables; t++) begin
      table_fmt[t] = t % 2 == 0 ? FmtBf16 : FmtFp16;
      table_dim[t] = dim_t'(16 + 32 * $urandom_range(15));
    end
    table_dim[0] = 10'd176;
    run_bags(60, 8);
    new_tables();

    // a row held locked while more rows than there are tickets complete behind it
    for (int round = 0; round < 2; round++) begin
      row_pool = 1 << 20;
      force_row = row_pool;
      hold_key = key_of(table_t'(0), row_t'(force_row));
      hold_after = 3 * CreditTickets;
      run_bags(3 * CreditTickets + 40, 8);
      if (hold_key != -1) fail("the held lock was never taken");
      $display("held lock: %0d rows completed while one row waited for its lock", hold_after);
      row_pool = 8;
      new_tables();
    end

    // one hot row, then two, each held locked while more of their updates than the lock share
    // wait in the optimizer; narrow rows so that the rings hold them
    for (int round = 0; round < 2; round++) begin
      row_pool = 64;
      table_fmt[0] = row_fmt_e'($urandom_range(2));
      table_dim[0] = dim_t'(8 * (1 + $urandom_range(7)));
      hot_rows.delete();
      for (int r = 0; r <= round; r++) begin
        hot_rows.push_back(row_pool + r);
        hot_sent[row_pool+r] = 0;
        hot_open[row_pool+r] = 0;
      end
      hot_limit = HotInside / hot_rows.size();
      hot_inside = 0;
      hot_peak = 0;
      hot_full = 1'b0;
      hot_others = 0;
      hot_last_cycle = cycle;
      hot_hold = 1'b1;
      run_bags(600, 8);
      if (hot_hold) fail("the hot rows were never granted");
      while (hot_left() != 0) run_bags(20, 8);
      foreach (hot_rows[i]) begin
        if (hot_sent[hot_rows[i]] != HotHeaders / hot_rows.size()) fail($sformatf("hot row %0d took %0d updates", hot_rows[i], hot_sent[hot_rows[i]]));
      end
      $display("hot rows: %0d rows with %0d updates, %0d waiting in the optimizer at most, %0d other rows completed while held",
               hot_rows.size(), HotHeaders, hot_peak, hot_others);
      hot_rows.delete();
      row_pool = 8;
      new_tables();
    end

    // the second update of a row allocated around the cycle the first one's release is sent
    p_read_error = 0;
    p_write_error = 0;
    p_skip = 0;
    for (int round = 0; round < 2; round++) begin
      table_adagrad[0] = round == 1;
      for (int offset = -8; offset < 8; offset++) release_race(offset);
      run_bags(0, 8);
    end
    $display("release race: %0d of 32 new updates allocated as the old one's release was sent", race_hits);
    if (race_hits == 0) fail("no new update met the release of its row");
    p_read_error = 10;
    p_write_error = 10;
    p_skip = 5;

    // resets in mid-traffic, each followed by a bag in the first cycle after it
    for (int round = 0; round < 3; round++) begin
      reset_in_traffic(200 + $urandom_range(2000));
      run_bags(30, 8);
    end

    // Many distinct rows, latency as in the throughput conditions. The rates are those of the
    // optimizer alone, so the lock share is lifted here.
    lock_share = Cfg.optim_rows;
    p_read_error = 0;
    p_write_error = 0;
    p_skip = 0;
    p_ready = 100;
    p_grad = 100;
    latency = 400;
    lock_delay = 50;
    row_pool = 1 << 20;
    for (int config_idx = 0; config_idx < 7; config_idx++) begin
      string name;
      logic fp32;
      logic adagrad;
      fp32 = config_idx < 2 || config_idx == 5;
      adagrad = config_idx % 2 == 1 || config_idx == 4;
      latency = config_idx < 5 ? 400 : 100;
      name = fp32 ? "FP32" : "BF16";
      if (adagrad) name = {name, " Adagrad"};
      else name = {name, " SGD"};
      if (config_idx == 4) name = {name, ", serial headers"};
      for (int t = 0; t < NumTables; t++) begin
        table_fmt[t] = fp32 ? FmtFp32 : FmtBf16;
        table_dim[t] = 10'd128;
        table_adagrad[t] = adagrad;
      end

      // headers only after the last beat, as mrb_out sends them
      serial_headers = config_idx == 4;
      first_cycle = cycle;
      rate_done = 0;
      held_sum = 0;
      run_bags(RateRows, 64);
      $display("rate: %s, dim 128, latency %0d: %0d rows in %0d cycles, %0.4f rows per cycle, %0.4f between first and last completion, %0.1f rows locked on average",
               name, latency, RateRows, last_done_cycle - first_cycle,
               real'(RateRows) / real'(last_done_cycle - first_cycle),
               real'(RateRows - 1) / real'(last_done_cycle - first_done_cycle),
               real'(held_sum) / real'(last_done_cycle - first_cycle));
    end

    $display("bags %0d, rows checked %0d, completions in error %0d", bags_done, rows_checked, errors_seen);
    if (rows_checked < 500 || errors_seen < 5) fail("too few rows or errors to be a test");
    $display("PASS tb_mrb_optim");
    $finish;
  end

  initial begin
    #(longint'(CycleLimit) * 10);
    fail("watchdog");
  end

endmodule

    // first AR cycle of each marked address range, on either port
    typedef struct {
      longint unsigned lo;
      longint unsigned hi;
      longint unsigned first_cycle;
      bit seen;
    } ar_mark_t;

    ar_mark_t ar_marks[$];
    bit ar_marks_on;

    task automatic mark_reads();
      forever begin
        @(posedge clk);
        if (rst_n !== 1'b1) continue;
        for (int p = 0; p < NumPorts; p++) begin
          longint unsigned addr;
          if (mem_req[p].ar_valid !== 1'b1 || mem_rsp[p].ar_ready !== 1'b1) continue;
          addr = longint'(mem_req[p].ar.addr);
          foreach (ar_marks[i])
            if (!ar_marks[i].seen && addr >= ar_marks[i].lo && addr < ar_marks[i].hi) begin
              ar_marks[i].seen = 1;
              ar_marks[i].first_cycle = cycle;
            end
        end
      end
    endtask

    task automatic mark_range(input longint unsigned lo, input longint unsigned bytes, output int index);
      ar_mark_t mark;
      mark.lo = lo;
      mark.hi = lo + bytes;
      ar_marks.push_back(mark);
      index = ar_marks.size() - 1;
      if (!ar_marks_on) begin
        ar_marks_on = 1;
        fork
          mark_reads();
        join_none
      end
    endtask

    function void unwatch(longint unsigned lo);
      foreach (store.watches[i])
        if (store.watches[i].lo == lo) begin
          store.watches.delete(i);
          return;
        end
    endfunction

    // completion records read back by software, so the completion ring can move with the job ring
    task wait_records_consumed(int q, longint unsigned limit = 100_000);
      longint unsigned start = cycle;
      if (!u_host.train) return;
      while (u_host.cpl_consumed[q] != 16'(sb.jobs_done[q]) && cycle - start < limit) @(posedge clk);
      if (u_host.cpl_consumed[q] != 16'(sb.jobs_done[q]))
        tb_error($sformatf("queue %0d: %0d records consumed of %0d written", q, u_host.cpl_consumed[q],
                           sb.jobs_done[q]));
    endtask

    task wait_queue_done(int q, longint unsigned limit);
      longint unsigned start = cycle;
      while (sb.pending[q].size() != 0 && cycle - start < limit) @(posedge clk);
      if (sb.pending[q].size() != 0)
        tb_error($sformatf("queue %0d: %0d jobs still pending after %0d cycles", q, sb.pending[q].size(), limit));
    endtask

    // disable a queue with nothing in flight, ring doorbells while it is disabled, then move its ring
    task move_with_pending(input mrb_tbl_desc d, input int pending, input int log2_entries, input int later);
      bit idle;
      logic [31:0] consumer;
      longint unsigned old_base;
      wait_queue_done(0, 1_000_000);
      u_host.queue_config(0, 0);
      u_host.wait_idle(0, 20_000, idle);
      if (!idle) tb_error("STATUS.idle still 0 with queue 0 disabled and no job left");
      wait_records_consumed(0);

      // a disabled queue reads no descriptor, however many are pending
      void'(store.add_watch(u_host.ring_base[0], 128 << u_host.ring_log2[0],
                            $sformatf("ring of disabled queue 0 at 0x%0h", u_host.ring_base[0])));
      u_host.reg_read(u_host.queue_reg(0, u_host.QConsumer), consumer);
      for (int i = 0; i < pending; i++) u_host.job(random_job(0, 3, d, urand_range(0, 12), 8));
      repeat (1500) @(posedge clk);
      u_host.expect_reg(u_host.queue_reg(0, u_host.QConsumer), consumer, 32'hffff);
      u_host.wait_idle(0, 1, idle);
      if (!idle) tb_error("STATUS.idle cleared by doorbell writes to a disabled queue");

      u_host.ring_move(0, log2_entries, old_base);
      tb_note($sformatf("queue 0 ring moved from 0x%0h to 0x%0h, %0d entries, consumer %0d, %0d pending", old_base,
                        u_host.ring_base[0], 1 << log2_entries, consumer[15:0], pending));
      u_host.queue_config(0, 1);
      for (int i = 0; i < later; i++) u_host.job(random_job(0, 3, d, urand_range(0, 12), 8));
    endtask

    // a queue disabled with jobs pending in its ring, moved to a ring of another base and size, and enabled again
    task test_queue_move();
      mrb_tbl_desc d;
      mrb_job first;
      bit idle;
      int settled;
      longint unsigned start;
      logic [31:0] value;
      start_block();
      make_table(3, TbFmtFp32, 32, 4096, 0, d);
      u_host.queue_setup(0, 3);
      u_host.queue_setup(1, 4);
      u_host.job(random_job(1, 3, d, 300, 8));

      // disabled in the middle of a job, the queue stays busy and dispatches nothing more
      first = random_job(0, 3, d, 400, 8);
      u_host.job(first);
      u_host.job(random_job(0, 3, d, 20, 8));
      u_host.job(random_job(0, 3, d, 20, 8));
      start = cycle;
      while (first.next_bag < 10 && cycle - start < 100_000) @(posedge clk);
      u_host.queue_config(0, 0);
      u_host.wait_idle(0, 6000, idle);
      if (idle) tb_error("STATUS.idle read 1 for a queue disabled in the middle of a job");
      settled = first.next_bag;
      repeat (4000) @(posedge clk);
      if (first.next_bag != settled)
        tb_error($sformatf("disabled queue output bags %0d to %0d long after the disable", settled, first.next_bag - 1));
      if (first.next_bag >= first.num_bags()) tb_error("the job of 400 bags ended while its queue was disabled");
      u_host.expect_reg(u_host.queue_reg(0, u_host.QStatus), 0, 32'h1);
      u_host.queue_config(0, 1);

      // a larger ring, then a smaller one across the wrap of the ring index
      move_with_pending(d, 6, 4, 3);
      move_with_pending(d, 5, 3, 3);

      wait_queue_done(0, 1_000_000);
      drain();
      store.drop_watches();
      u_host.reg_read(u_host.queue_reg(0, u_host.QConsumer), value);
      if (value[15:0] != u_host.producer[0])
        tb_error($sformatf("queue 0 CONSUMER %0d after %0d jobs", value[15:0], u_host.producer[0]));
      if (sb.jobs_done[0] != 20) tb_error($sformatf("queue 0 completed %0d jobs, 20 posted", sb.jobs_done[0]));
      check_completion_counts();
    endtask

    // bags in flight, from the dispatch counter and the vectors seen
    task bags_in_flight(output int count);
      logic [31:0] dispatched;
      u_host.read_counter(0, dispatched);
      count = int'(dispatched) - sb.vectors_checked;
    endtask

    // The wait of a level for a late queue in credit ends within 64 cycles also while every slot is in use. Level 0
    // holds every slot with long deterministic bags, queue 0 of level 3 holds credit while its first job's offsets
    // are held in the memory, and queue 1 of level 3 spends its quantum of 32 rows on each bag of 32 rows.
    task test_sched_wait_full();
      localparam int Rounds = 4;
      localparam int LowQueues = 8;
      localparam int LevelWait = 64;
      localparam int Turnovers = 3;
      mrb_tbl_desc low_table;
      mrb_tbl_desc own_table;
      mrb_job low[$];
      mrb_job starved = new();
      mrb_job late = new();
      int marks[$];
      int mark;
      int offsets_beats[2];
      int offsets_lines;
      int lag;
      int bag;
      int in_flight;
      longint unsigned start;
      longint unsigned doorbell_cycle;
      max_cycles = 3_000_000;
      start_block();
      target_memory(200);
      lag = mem[0].latency + mem[0].jitter + 100;
      make_table(41, TbFmtFp32, 16, 4_194_304, 0, low_table, 0);
      make_table(42, TbFmtFp32, 16, 8192, 0, own_table, 0);

      for (int q = 2; q < 2 + LowQueues; q++) begin
        mrb_job j = uniform_job(q, 41, low_table.rows, 60, 48, 48, TbOrderDeterministic);
        u_host.queue_setup(q, 4, 0, 1, 0);
        low.push_back(j);
        u_host.job(j);
      end
      u_host.queue_setup(0, 4, 3, 255, 0);
      u_host.queue_setup(1, 4, 3, 1, 0);

      // past the first cohort of level 0 bags, so slots free one by one
      start = cycle;
      while (low_vectors(low) < 160 && cycle - start < 300_000) @(posedge clk);
      bags_in_flight(in_flight);
      tb_note($sformatf("level 0 output %0d vectors, %0d bags in flight", low_vectors(low), in_flight));

      // rows of bag k of queue 1 are 32k to 32k + 31, so its first row read marks its dispatch
      starved.queue = 1;
      starved.table_id = 42;
      starved.out_fmt = TbOutFp32;
      starved.tag = $urandom;
      for (int k = 0; k < 16; k++) begin
        longint picks[$];
        for (int i = 0; i < 32; i++) picks.push_back(32 * k + i);
        picks.shuffle();
        starved.add_bag(picks);
        mark_range(own_table.row_addr(32 * k), 32 * longint'(own_table.stride), mark);
        marks.push_back(mark);
      end
      u_host.job(starved);
      offsets_lines = int'(((starved.off_addr + 4 * 17 - 1) >> 6) - (starved.off_addr >> 6) + 1);
      for (int p = 0; p < 2; p++) offsets_beats[p] = mem[p].count_beats(starved.off_addr & ~64'h3f, 64 * offsets_lines);
      start = cycle;
      while (mem[0].beat_ranges[offsets_beats[0]].beats + mem[1].beat_ranges[offsets_beats[1]].beats < offsets_lines &&
             cycle - start < 20_000)
        @(posedge clk);
      if (mem[0].beat_ranges[offsets_beats[0]].beats + mem[1].beat_ranges[offsets_beats[1]].beats < offsets_lines)
        tb_error("queue 1 offsets not returned");

      // queue 0 has work and credit but its first bag never forms while its offsets are held
      late.queue = 0;
      late.table_id = 42;
      late.out_fmt = TbOutFp32;
      late.tag = $urandom;
      for (int k = 0; k < 4; k++) late.add_bag({longint'(4096 + 8 * k), longint'(4097 + 8 * k)});
      u_host.job_place(late);
      for (int p = 0; p < 2; p++) mem[p].hold(late.off_addr & ~64'h3f, 128);
      late.min_version = model.acked[42];
      late.doorbell_cycle = cycle;
      sb.expect_job(late);
      u_host.producer[0]++;
      u_host.reg_write(u_host.queue_reg(0, u_host.QDoorbell), 32'(u_host.producer[0]));
      doorbell_cycle = cycle;
      for (int k = 0; k < 2; k++) begin
        mrb_job j = new();
        j.queue = 0;
        j.table_id = 42;
        j.tag = $urandom;
        j.add_bag({longint'(5000 + k)});
        u_host.job(j);
      end

      // the first bag of queue 1 dispatched after queue 0 has work
      bag = -1;
      start = cycle;
      while (bag < 0 && cycle - start < 50_000) begin
        @(posedge clk);
        foreach (marks[k]) if (ar_marks[marks[k]].seen && ar_marks[marks[k]].first_cycle >= doorbell_cycle) begin
          bag = k;
          break;
        end
      end
      if (bag < 0 || bag + Rounds >= marks.size()) tb_error($sformatf("queue 1 bag %0d first read after the doorbell", bag));

      for (int round = 1; round <= Rounds && bag >= 0 && bag + round < marks.size(); round++) begin
        int k = bag + round;
        longint unsigned previous = ar_marks[marks[k-1]].first_cycle;
        longint unsigned turnover = 0;
        longint unsigned bound = 0;
        longint unsigned deadline = 0;
        int count = low_vectors(low);
        int count_bound = 0;
        bit failed = 0;
        bags_in_flight(in_flight);
        if (in_flight < 120) tb_error($sformatf("round %0d: only %0d bags in flight, so slots were free", round, in_flight));

        // the wait starts at the latest at the first decision after the grant, which a turnover of a level 0 slot
        // brings; after the wait a pending lower-level grant, the refill and queue 1 take the next turnovers
        while (!ar_marks[marks[k]].seen) begin
          @(posedge clk);
          if (turnover == 0 && low_vectors(low) > count) begin
            turnover = cycle;
            bound = cycle + LevelWait;
          end
          if (bound != 0 && cycle == bound) count_bound = low_vectors(low);
          if (bound != 0 && cycle > bound && deadline == 0 && low_vectors(low) - count_bound >= Turnovers)
            deadline = cycle + lag;
          if (deadline != 0 && cycle > deadline) begin
            tb_error($sformatf("round %0d: queue 1 bag %0d not read by %0d, %0d cycles after its bag %0d, while level 0 output %0d vectors after the wait ended at %0d",
                               round, k, cycle, cycle - previous, k - 1, low_vectors(low) - count_bound, bound));
            failed = 1;
            break;
          end
          if (cycle - previous > 100_000) begin
            tb_error($sformatf("round %0d: no level 0 turnover in 100,000 cycles", round));
            failed = 1;
            break;
          end
        end
        foreach (low[i])
          if (bags_left(low[i]) < 4) tb_error($sformatf("round %0d: level 0 queue %0d ran out of bags", round, low[i].queue));
        if (failed) break;
        tb_note($sformatf("round %0d: queue 1 bag %0d read %0d cycles after bag %0d, %0d after the wait bound, %0d level 0 vectors after the bound",
                          round, k, ar_marks[marks[k]].first_cycle - previous, k - 1,
                          longint'(ar_marks[marks[k]].first_cycle) - longint'(bound), low_vectors(low) - count_bound));
      end

      for (int p = 0; p < 2; p++) mem[p].end_hold();
      drain(2_000_000);
      check_completion_counts();
    endtask

    function int low_vectors(mrb_job jobs[$]);
      int total = 0;
      foreach (jobs[i]) total += jobs[i].next_bag;
      return total;
    endfunction

    // a lookup job that reads no row at or above limit
    function mrb_job rows_below(int q, int t, mrb_tbl_desc d, int bags, int max_rows, longint limit);
      mrb_job j = random_job(q, t, d, bags, max_rows);
      foreach (j.indices[i]) j.indices[i] = j.indices[i] % limit;
      return j;
    endfunction

    // a 33rd software lock of a new row is refused at once with LOCK_FULL, and a lock after a release is taken
    task test_lock_full();
      localparam int HostLocks = 32;
      localparam int RefuseCycles = 16;
      localparam longint unsigned AckLimit = 20_000;
      mrb_tbl_desc d;
      longint locked[$];
      longint extra;
      bit slverr;
      bit seen;
      int cycles;
      logic [31:0] status;
      mrb_job held;
      mrb_job probe;
      start_block();
      make_table(5, TbFmtFp32, 32, 4096, 0, d);
      setup_queues(3);
      for (int r = 0; r <= HostLocks; r++) locked.push_back(3000 + 3 * r);
      extra = locked.pop_back();
      u_host.job(rows_below(0, 5, d, 300, 8, 3000));

      foreach (locked[i]) begin
        u_host.lock_command(5, locked[i], 1, slverr, cycles);
        if (slverr) tb_error($sformatf("lock %0d of row %0d refused", i + 1, locked[i]));
        u_host.wait_lock_status(0, AckLimit, seen);
        if (!seen) tb_fatal($sformatf("no lock acknowledge for row %0d", locked[i]));
        void'(store.add_watch(d.row_addr(locked[i]), d.stride, $sformatf("row %0d locked by software", locked[i])));
      end

      // a bag that needs a locked row waits, while the bags of other rows go on
      held = new();
      held.queue = 1;
      held.table_id = 5;
      held.order = TbOrderDeterministic;
      held.tag = $urandom;
      for (int b = 0; b < 12; b++) held.add_bag(b == 5 ? {longint'(b), locked[7]} : {longint'(b)});
      u_host.job(held);

      u_host.lock_command(5, extra, 1, slverr, cycles);
      tb_note($sformatf("33rd lock: PSLVERR %0d after %0d cycles", slverr, cycles));
      if (!slverr) tb_error("a 33rd software lock completed without PSLVERR");
      if (cycles > RefuseCycles) tb_error($sformatf("a 33rd software lock took %0d cycles", cycles));
      u_host.reg_read(u_host.RegLockStatus, status);
      if (!status[3]) tb_error($sformatf("LOCK_STATUS 0x%0h after a refused lock, LOCK_FULL clear", status));
      if (status[2:0] != 0) tb_error($sformatf("LOCK_STATUS 0x%0h after a refused lock, BUSY or an acknowledge set", status));

      // the refused lock took no entry, so a job of that row completes while 32 locks are held
      probe = new();
      probe.queue = 2;
      probe.table_id = 5;
      probe.order = TbOrderDeterministic;
      probe.tag = $urandom;
      for (int b = 0; b < 4; b++) probe.add_bag({extra, longint'(b)});
      u_host.job(probe);
      wait_queue_done(2, 200_000);
      if (sb.pending[1].size() == 0) tb_error("a bag of a locked row completed while the lock was held");

      // a relock of a held row is taken and clears LOCK_FULL
      u_host.lock_command(5, locked[0], 1, slverr, cycles);
      if (slverr) tb_error("relock of a row held by software refused");
      u_host.wait_lock_status(0, AckLimit, seen);
      if (!seen) tb_fatal("no acknowledge for a relock of a held row");
      u_host.reg_read(u_host.RegLockStatus, status);
      if (status[3]) tb_error($sformatf("LOCK_STATUS 0x%0h, LOCK_FULL still set after a command was taken", status));

      u_host.lock_command(5, extra, 1, slverr, cycles);
      if (!slverr || cycles > RefuseCycles) tb_error($sformatf("second 33rd lock: PSLVERR %0d after %0d cycles", slverr, cycles));
      u_host.expect_reg(u_host.RegLockStatus, 32'h8, 32'hf);

      // a release is taken and clears LOCK_FULL, and its lock stops counting once RELEASE_ACK reads 1
      unwatch(d.row_addr(locked[0]));
      u_host.lock_command(5, locked[0], 2, slverr, cycles);
      if (slverr) tb_error("release refused with software at 32 locks");
      u_host.wait_lock_status(1, AckLimit, seen);
      if (!seen) tb_fatal($sformatf("no release acknowledge for row %0d", locked[0]));
      u_host.reg_read(u_host.RegLockStatus, status);
      if (status[3]) tb_error($sformatf("LOCK_STATUS 0x%0h, LOCK_FULL still set after a release", status));
      u_host.lock_command(5, extra, 1, slverr, cycles);
      if (slverr) tb_error($sformatf("lock of row %0d refused right after a release acknowledge", extra));
      u_host.wait_lock_status(0, AckLimit, seen);
      if (!seen) tb_fatal($sformatf("no lock acknowledge for row %0d after a release", extra));
      void'(store.add_watch(d.row_addr(extra), d.stride, $sformatf("row %0d locked by software", extra)));
      locked[0] = extra;

      foreach (locked[i]) begin
        unwatch(d.row_addr(locked[i]));
        u_host.lock_command(5, locked[i], 2, slverr, cycles);
        if (slverr) tb_error($sformatf("release of row %0d refused", locked[i]));
        u_host.wait_lock_status(1, AckLimit, seen);
        if (!seen) tb_fatal($sformatf("no release acknowledge for row %0d", locked[i]));
      end
      drain();
      store.drop_watches();
      check_completion_counts();
    endtask

`ifdef MRB_TB_TRAIN
    // Case flags of the lookup and progress threads of optim_rate. They are members because, as locals
    // of the task, the forked threads never saw them cleared under Verilator and went on posting lookups.
    int optim_pacing;
    int optim_progress;
    int optim_lookups;
    int optim_bags;
    bit optim_posting;

    // optimizer rows per cycle at dimension 128 with 400-cycle memory while lookups run on another table
    task test_optim_rate();
      localparam int Warm = 80;
      localparam int WindowRows = 320;
      // more rows than tickets follow the window, so the optimizer is still full when it closes
      localparam int Tail = 160;
      localparam longint unsigned CaseLimit = 60_000;
      string names[4] = '{"fp32_sgd", "fp32_adagrad", "bf16_sgd", "bf16_adagrad"};
      real floors[4] = '{0.0819, 0.0801, 0.0927, 0.0918};
      real rates[4];
      string widths_used[4];
      mrb_tbl_desc look;
      int vectors_before;
      int widths = 0;
      string load = "paced";
      string widths_name;
      max_cycles = 400_000;
      if (!u_host.train) begin
        tb_error("optim_rate needs mrb_train");
        return;
      end

      // +OPTIM_WIDTHS forces the offset and index width of every job, +OPTIM_LOAD picks the lookup load
      void'($value$plusargs("OPTIM_WIDTHS=%d", widths));
      void'($value$plusargs("OPTIM_LOAD=%s", load));
      if (widths != 0 && widths != 32 && widths != 64) begin
        tb_error($sformatf("+OPTIM_WIDTHS=%0d, 32 or 64 expected", widths));
        return;
      end
      if (load != "paced" && load != "pending") begin
        tb_error($sformatf("+OPTIM_LOAD=%s, paced or pending expected", load));
        return;
      end
      widths_name = widths == 0 ? "drawn" : $sformatf("%0d-bit", widths);
      start_block();
      target_memory(400);
      for (int p = 0; p < 2; p++) begin
        mem[p].write_latency = 400;
        mem[p].write_jitter = 16;
        mem[p].awready_pct = 100;
        mem[p].wready_pct = 100;
      end
      make_table(50, TbFmtBf16, 128, 4_194_304, 0, look, 0);
      setup_queues(3, 5);
      optim_lookups = 0;
      optim_bags = 0;
      optim_posting = 0;
      vectors_before = sb.vectors_checked;

      for (int c = 0; c < 4; c++) begin
        mrb_tbl_desc d;
        longint rows[$];
        mrb_job grad;
        int ranges[2];
        int segments = Warm + WindowRows + Tail;
        int beats_per_row;
        longint unsigned start;
        longint unsigned window_start;
        make_table(10 + c, c < 2 ? TbFmtFp32 : TbFmtBf16, 128, 1 << 16, 0, d, 0);
        beats_per_row = row_beat_count(d.fmt, d.dim);
        for (int p = 0; p < 2; p++) ranges[p] = mem[p].count_write_beats(d.base, d.rows * longint'(d.stride));
        pick_rows(segments, d.rows, rows);
        grad = grad_plan_job(0, 10 + c, rows, c % 2, 1, 64);
        if (widths != 0) begin
          grad.off64 = widths == 64;
          grad.idx64 = widths == 64;
        end
        widths_used[c] = $sformatf("offsets %0d-bit, indices %0d-bit", grad.off64 ? 64 : 32, grad.idx64 ? 64 : 32);
        u_host.grad_job(grad);

        // paced: 4 bags of 8 rows every 500 cycles on queues 1 and 2
        // pending: 3 jobs of 16 bags of 8 rows always posted and not complete on queue 1
        optim_pacing = c + 1;
        fork
          begin
            automatic int mine = c + 1;
            int k = 0;
            int bags = load == "pending" ? 16 : 4;
            mrb_job j;
            while (optim_pacing == mine) begin
              if (load == "pending" && optim_lookups - sb.jobs_done[1] >= 3) begin
                @(posedge clk);
                continue;
              end
              j = uniform_job(load == "pending" ? 1 : 1 + k % 2, 50, look.rows, bags, 8, 8);
              if (widths != 0) begin
                j.off64 = widths == 64;
                j.idx64 = widths == 64;
              end
              optim_posting = 1;
              u_host.job(j);
              optim_posting = 0;
              optim_lookups++;
              optim_bags += bags;
              k++;
              if (load == "paced") repeat (500) @(posedge clk);
            end
          end
        join_none

        // progress
        fork
          begin
            automatic int mine = c + 1;
            while (optim_pacing == mine || (optim_pacing == 0 && optim_progress == mine)) begin
              repeat (1000) @(posedge clk);
              $display("optim_rate %s: cycle %0d, %0d of %0d rows written", names[mine-1], cycle,
                       optim_rows(ranges, beats_per_row), segments);
            end
          end
        join_none
        optim_progress = c + 1;

        // cycles taken by the rows after the warm-up
        start = cycle;
        while (optim_rows(ranges, beats_per_row) < Warm && cycle - start < CaseLimit) @(posedge clk);
        window_start = cycle;
        while (optim_rows(ranges, beats_per_row) < Warm + WindowRows && cycle - start < CaseLimit) @(posedge clk);
        optim_pacing = 0;
        if (optim_rows(ranges, beats_per_row) < Warm + WindowRows)
          tb_fatal($sformatf("%s: %0d of %0d rows written after %0d cycles", names[c],
                             optim_rows(ranges, beats_per_row), segments, CaseLimit));
        rates[c] = real'(WindowRows) / real'(cycle - window_start);
        $display("optim_rate %s: %0d rows in %0d cycles from cycle %0d, %s", names[c], WindowRows,
                 cycle - window_start, window_start, widths_used[c]);

        // a lookup still being placed is not yet counted by the scoreboard, so drain would not wait for it
        while (optim_posting) @(posedge clk);
        drain(CaseLimit);
        optim_progress = 0;
      end
      check_completion_counts();
      check_cpl_producers();

      // every lookup posted beside the optimizer completes with its vectors checked
      $display("optim_rate: %0d lookup jobs posted, %0d completed, %0d vectors checked", optim_lookups,
               sb.jobs_done[1] + sb.jobs_done[2], sb.vectors_checked - vectors_before);
      if (sb.jobs_done[1] + sb.jobs_done[2] != optim_lookups)
        tb_error($sformatf("%0d of %0d lookup jobs completed", sb.jobs_done[1] + sb.jobs_done[2], optim_lookups));
      if (sb.vectors_checked - vectors_before < optim_bags)
        tb_error($sformatf("%0d lookup vectors checked for %0d bags", sb.vectors_checked - vectors_before,
                           optim_bags));

      $display("optim_rate %s=%0.4f %s=%0.4f %s=%0.4f %s=%0.4f rows per cycle (window of %0d rows, widths %s, load %s)",
               names[0], rates[0], names[1], rates[1], names[2], rates[2], names[3], rates[3], WindowRows,
               widths_name, load);
      foreach (rates[c])
        if (rates[c] < floors[c])
          tb_error($sformatf("%s: %0.4f rows per cycle, floor %0.4f", names[c], rates[c], floors[c]));
      if (sb.rows_checked < 4 * Warm) tb_error($sformatf("only %0d updated rows checked", sb.rows_checked));
    endtask

    // rows of a table written back, from its write beats answered OKAY
    function int optim_rows(int ranges[2], int beats_per_row);
      longint unsigned beats = 0;
      for (int p = 0; p < 2; p++) beats += mem[p].write_ranges[ranges[p]].beats;
      return int'(beats / longint'(beats_per_row));
    endfunction
`endif

    task run_ctrl_test(input string name, output bit known);
      known = 1;
      case (name)
        "queue_move": test_queue_move();
        "sched_wait_full": test_sched_wait_full();
        "lock_full": test_lock_full();
`ifdef MRB_TB_TRAIN
        "optim_rate": test_optim_rate();
`endif
        default: run_regmap_test(name, known);
      endcase
    endtask

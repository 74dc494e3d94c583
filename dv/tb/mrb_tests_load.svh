    // row reads accepted on the AR channels, per watched address range
    typedef struct {
      longint unsigned lo;
      longint unsigned hi;
      int reads;
      longint unsigned first_cycle;
      longint unsigned last_cycle;
    } read_range_t;

    read_range_t read_ranges[$];
    bit read_watch_on;

    task automatic watch_reads();
      forever begin
        @(posedge clk);
        if (rst_n !== 1'b1) continue;
        for (int p = 0; p < NumPorts; p++) begin
          longint unsigned addr;
          if (mem_req[p].ar_valid !== 1'b1 || mem_rsp[p].ar_ready !== 1'b1) continue;
          addr = longint'(mem_req[p].ar.addr);
          foreach (read_ranges[i]) begin
            if (addr < read_ranges[i].lo || addr >= read_ranges[i].hi) continue;
            if (read_ranges[i].reads == 0) read_ranges[i].first_cycle = cycle;
            read_ranges[i].reads++;
            read_ranges[i].last_cycle = cycle;
          end
        end
      end
    endtask

    task automatic watch_range(input longint unsigned lo, input longint unsigned bytes, output int index);
      read_range_t range;
      range.lo = lo;
      range.hi = lo + bytes;
      read_ranges.push_back(range);
      index = read_ranges.size() - 1;
      if (!read_watch_on) begin
        read_watch_on = 1;
        fork
          watch_reads();
        join_none
      end
    endtask

    // memory and sink as in the throughput targets
    function void target_memory(int latency = 400);
      for (int p = 0; p < 2; p++) begin
        mem[p].latency = latency;
        mem[p].jitter = 16;
        mem[p].arready_pct = 100;
        mem[p].rgap_pct = 0;
        mem[p].interleave_pct = 30;
      end
      sink.mode = mrb_stream_sink::ReadyAlways;
    endfunction

    function mrb_job uniform_job(int q, int t, longint unsigned rows, int bags, int rows_lo, int rows_hi,
                                 int order = TbOrderArrival, int pool = TbPoolSum);
      mrb_job j = new();
      j.queue = q;
      j.table_id = t;
      j.pool = pool;
      j.order = order;
      j.out_fmt = TbOutBf16;
      j.tag = $urandom;
      for (int b = 0; b < bags; b++) begin
        longint picks[$];
        int n = urand_range(rows_lo, rows_hi);
        for (int i = 0; i < n; i++) picks.push_back(longint'({$urandom, $urandom} % rows));
        j.add_bag(picks);
      end
      return j;
    endfunction

    function mrb_job clone_job(mrb_job j);
      mrb_job c = new();
      c.queue = j.queue;
      c.table_id = j.table_id;
      c.pool = j.pool;
      c.order = j.order;
      c.oor = j.oor;
      c.out_fmt = j.out_fmt;
      c.idx64 = j.idx64;
      c.off64 = j.off64;
      c.tag = j.tag;
      c.offsets = j.offsets;
      c.indices = j.indices;
      c.weights = j.weights;
      return c;
    endfunction

    function longint rows_out(mrb_job j);
      return longint'(j.offsets[j.next_bag] - j.offsets[0]);
    endfunction

    function int bags_left(mrb_job j);
      return j.num_bags() - j.next_bag;
    endfunction

    // a new version of table t in fresh memory with its own contents
    task stage_fresh(input int t, input mrb_tbl_desc d, output mrb_tbl_desc next);
      next = d.copy();
      next.base = table_heap + 64 * urand_range(0, 63);
      table_heap = (next.base + next.rows * longint'(next.stride) + 4095) & ~64'hfff;
      void'(store.add_region(next.base, next.rows, next.stride, next.dim, next.fmt, 0, {$urandom, $urandom}));
      u_host.tbl_stage(t, next);
    endtask

    task commit_fresh(input int t, input mrb_tbl_desc d, output mrb_tbl_desc next, output longint version);
      stage_fresh(t, d, next);
      u_host.tbl_commit(t, version);
    endtask

    // read-beat slots used per port, pooling factor 32 over 4M rows, 16 queues
    task measure_read_slots(input int fmt, input int dim, input int order, input real target);
      mrb_tbl_desc d;
      mrb_job jobs[16];
      int bags = 64;
      longint unsigned warm;
      int min_window = 20_000;
      void'($value$plusargs("PERF_BAGS=%d", bags));
      start_block();
      target_memory();
      make_table(20, fmt, dim, 4_194_304, 0, d, 0);
      setup_queues(16, 5);
      foreach (jobs[q]) begin
        jobs[q] = uniform_job(q, 20, d.rows, bags, 32, 32, order);
        jobs[q].tag = q;
        u_host.job(jobs[q]);
      end
      warm = cycle;
      while (mem[0].beats_total + mem[1].beats_total < 4000 && cycle - warm < 200_000) @(posedge clk);
      if (mem[0].beats_total + mem[1].beats_total < 4000) tb_error("no read traffic to measure");
      for (int p = 0; p < 2; p++) mem[p].start_window();
      while (sb.vectors_checked < 16 * bags * 3 / 4 && cycle - warm < 2_000_000) @(posedge clk);
      for (int p = 0; p < 2; p++) mem[p].measuring = 0;
      $display("port0_util=%0.2f port1_util=%0.2f (target %0.2f, window %0d cycles, stride %0d)",
               mem[0].utilization(), mem[1].utilization(), target, mem[0].cycles_window, d.stride);
      foreach (jobs[q])
        if (bags_left(jobs[q]) == 0) tb_error($sformatf("queue %0d ran out of bags inside the window", q));
      if (mem[0].cycles_window < min_window)
        tb_error($sformatf("measured over %0d cycles, at least %0d needed", mem[0].cycles_window, min_window));
      for (int p = 0; p < 2; p++)
        if (mem[p].utilization() < target)
          tb_error($sformatf("port %0d used %0.1f%% of read-beat slots, target %0.1f%%", p,
                             100.0 * mem[p].utilization(), 100.0 * target));
      drain(3_000_000);
      check_completion_counts();
    endtask

    task test_perf_int8();
      measure_read_slots(TbFmtInt8, 128, TbOrderArrival, 0.90);
    endtask

    // INT4 rows are compute-bound at half a port's bandwidth, so the target is 90% of that half
    task test_perf_int4();
      measure_read_slots(TbFmtInt4, 128, TbOrderArrival, 0.45);
    endtask

    // other tables keep their rate while one table is committed and patched
    task test_commit_load();
      localparam int Queues = 15;
      mrb_tbl_desc tables[Queues];
      mrb_tbl_desc hot_table;
      mrb_job plan[Queues];
      mrb_job hot_plan[$];
      int gaps[$];
      int ranges[Queues];
      longint unsigned beats[2][Queues];
      longint unsigned total[2];
      int window = 40_000;
      int settle = 8_000;
      int bags = 72;
      longint hot_row = 4242;
      int commits = 0;
      real worst = 0.0;
      void'($value$plusargs("LOAD_BAGS=%d", bags));
      void'($value$plusargs("LOAD_WINDOW=%d", window));

      for (int run = 0; run < 2; run++) begin
        mrb_job jobs[Queues];
        mrb_job after_ack[$];
        longint ack_version[$];
        longint unsigned start_beats[Queues];
        bit measuring = 1;
        if (run == 1) apply_reset();
        start_block();
        target_memory();

        // one table per measured queue, so its read beats are found by address
        if (run == 0) begin
          for (int q = 0; q < Queues; q++) begin
            make_table(20 + q, TbFmtBf16, 128, 4_194_304, 0, tables[q], 0);
            for (int p = 0; p < 2; p++)
              ranges[q] = mem[p].count_beats(tables[q].base, tables[q].rows * longint'(tables[q].stride));
            plan[q] = uniform_job(q, 20 + q, tables[q].rows, bags, 32, 32);
          end
          make_table(7, TbFmtBf16, 128, 65_536, 0, hot_table, 0);
          for (int k = 0; k < (settle + window) / 1200 + 4; k++) begin
            mrb_job j = uniform_job(15, 7, hot_table.rows, 6, 8, 32);
            for (int b = 0; b < j.num_bags(); b++) begin
              for (longint unsigned i = j.offsets[b]; i < j.offsets[b+1]; i++)
                if (j.indices[i] == hot_row) j.indices[i] = hot_row + 1;
              j.indices[j.offsets[b]] = hot_row;
            end
            hot_plan.push_back(j);
            gaps.push_back(urand_range(1200, 1800));
          end
        end else begin
          longint version;
          for (int q = 0; q < Queues; q++) u_host.tbl_load(20 + q, tables[q], version);
          u_host.tbl_load(7, hot_table, version);
        end
        setup_queues(16, 5);

        // both runs draw the same memory latencies until their traffic differs
        void'($urandom(seed + 1000));
        for (int q = 0; q < Queues; q++) begin
          jobs[q] = clone_job(plan[q]);
          u_host.job(jobs[q]);
        end

        fork
          begin
            repeat (settle) @(posedge clk);
            foreach (start_beats[q]) start_beats[q] = table_beats(ranges[q]);
            repeat (window) @(posedge clk);
            measuring = 0;
            total[run] = 0;
            foreach (jobs[q]) begin
              beats[run][q] = table_beats(ranges[q]) - start_beats[q];
              total[run] += beats[run][q];
              if (bags_left(jobs[q]) < 8)
                tb_error($sformatf("queue %0d ran out of bags inside the window (run %0d)", q, run));
            end
          end
          begin
            mrb_tbl_desc current = hot_table;
            foreach (hot_plan[k]) begin
              mrb_job j = clone_job(hot_plan[k]);
              repeat (gaps[k]) @(posedge clk);
              if (!measuring) break;
              if (run == 1) begin
                mrb_tbl_desc next;
                longint version;
                commit_fresh(7, current, next, version);
                current = next;
                commits++;
                u_host.job(j);
                after_ack.push_back(j);
                ack_version.push_back(version);
                if (k % 3 == 1) begin
                  bit [7:0] data[] = new[row_size(current.fmt, current.dim)];
                  foreach (data[i]) data[i] = (i % 2 == 1) ? 8'h3f : 8'($urandom);
                  u_host.row_patch(7, hot_row, data);
                end
              end else u_host.job(j);
            end
          end
        join
        drain(3_000_000);
        check_completion_counts();
        foreach (after_ack[i])
          if (after_ack[i].first_version < ack_version[i])
            tb_error($sformatf("job posted after the acknowledge of version %0d read version %0d", ack_version[i],
                               after_ack[i].first_version));
      end

      if (commits < 10) tb_error($sformatf("only %0d commits inside the window", commits));
      for (int q = 0; q < Queues; q++) begin
        real kept = beats[0][q] == 0 ? 0.0 : real'(beats[1][q]) / real'(beats[0][q]);
        if (q == 0 || kept < worst) worst = kept;
        tb_note($sformatf("queue %0d: %0d read beats alone, %0d under commits, %0.2f%% kept", q, beats[0][q],
                          beats[1][q], 100.0 * kept));
        if (beats[0][q] == 0) tb_error($sformatf("queue %0d read nothing in the window without commits", q));
        else if (kept < 0.85)
          tb_error($sformatf("queue %0d kept %0.2f%% of its read beats during commits, at least 85%% required", q,
                             100.0 * kept));
      end
      $display("commit_load worst_kept=%0.2f%% all_kept=%0.2f%% (target 85%%, window %0d cycles, %0d commits)",
               100.0 * worst, total[0] == 0 ? 0.0 : 100.0 * real'(total[1]) / real'(total[0]), window, commits);
      tb_note($sformatf("worst acknowledge %0d cycles after the COMMIT write", u_host.commit_worst));
    endtask

    // read beats of one counted range on both ports
    function longint unsigned table_beats(int range);
      return mem[0].beat_ranges[range].beats + mem[1].beat_ranges[range].beats;
    endfunction

    // each queue's share of rows against its share of the weights
    function void check_shares(string what, int queues[$], int weights[$], longint rows[$]);
      int tolerance_pct = 10;
      longint total = 0;
      int weight_sum = 0;
      void'($value$plusargs("SHARE_TOLERANCE=%d", tolerance_pct));
      foreach (queues[i]) begin
        total += rows[i];
        weight_sum += weights[i];
      end
      if (total == 0) begin
        tb_error($sformatf("%s: no rows in the window", what));
        return;
      end
      foreach (queues[i]) begin
        real share = real'(rows[i]) / real'(total);
        real expected = real'(weights[i]) / real'(weight_sum);
        real tolerance = real'(tolerance_pct) / 100.0;
        tb_note($sformatf("%s: queue %0d weight %0d, %0d rows, share %0.3f, expected %0.3f", what, queues[i], weights[i],
                          rows[i], share, expected));
        if (share < expected * (1.0 - tolerance) || share > expected * (1.0 + tolerance))
          tb_error($sformatf("%s: queue %0d took %0.3f of the rows, weight share %0.3f, tolerance %0d%%", what,
                             queues[i], share, expected, tolerance_pct));
      end
    endfunction

    // Every measured queue must stay backlogged and the ports busy for the whole window. Otherwise a queue can
    // lack a formed bag at a decision, and the specification then promises no share.
    task measure_rows(input string what, input mrb_job jobs[$], input longint target, input int tail,
                      output longint rows[$]);
      longint start[$];
      longint total = 0;
      longint unsigned opened = cycle;
      longint unsigned limit = 64 * target;
      bit low = 0;
      rows.delete();
      foreach (jobs[i]) start.push_back(rows_out(jobs[i]));
      for (int p = 0; p < 2; p++) mem[p].start_window();
      while (total < target && cycle - opened < limit && !low) begin
        @(posedge clk);
        total = 0;
        foreach (jobs[i]) begin
          total += rows_out(jobs[i]) - start[i];
          if (bags_left(jobs[i]) - tail <= 130) low = 1;
        end
      end
      for (int p = 0; p < 2; p++) mem[p].measuring = 0;
      foreach (jobs[i]) rows.push_back(rows_out(jobs[i]) - start[i]);
      tb_note($sformatf("%s: %0d rows in %0d cycles, read-beat slots used %0.3f and %0.3f", what, total, cycle - opened,
                        mem[0].utilization(), mem[1].utilization()));
      if (low) tb_error($sformatf("%s: a queue ran low on bags after %0d of %0d rows", what, total, target));
      else if (total < target) tb_error($sformatf("%s: %0d of %0d rows in %0d cycles", what, total, target, limit));
      for (int p = 0; p < 2; p++)
        if (mem[p].utilization() < 0.90)
          tb_error($sformatf("%s: port %0d used %0.1f%% of read-beat slots, so the ports did not limit dispatch", what,
                             p, 100.0 * mem[p].utilization()));
    endtask

    // wait until the listed jobs have output this many rows together
    task wait_rows(input mrb_job jobs[$], input longint count);
      longint start[$];
      longint total = 0;
      foreach (jobs[i]) start.push_back(rows_out(jobs[i]));
      while (total < count) begin
        @(posedge clk);
        total = 0;
        foreach (jobs[i]) total += rows_out(jobs[i]) - start[i];
      end
    endtask

    // bags of the given sizes, then one-row bags that drain quickly once the measuring is over
    function mrb_job sched_job(int q, mrb_tbl_desc d, int bags, int rows_lo, int rows_hi, int tail);
      mrb_job j = uniform_job(q, 40, d.rows, bags, rows_lo, rows_hi);
      for (int b = 0; b < tail; b++) j.add_bag({longint'($urandom % d.rows)});
      return j;
    endfunction

    // Rows of 1 KiB keep the ports, not bag forming, the limit, so that each queue
    // has its next bag formed at every decision.
    task sched_table(output mrb_tbl_desc d, input int dim = 256);
      void'($value$plusargs("SCHED_DIM=%d", dim));
      target_memory();
      make_table(40, TbFmtFp32, dim, 4_194_304, 0, d, 0);
    endtask

    // bags of rows that no other bag of the test reads, so every row read names its bag
    function mrb_job distinct_job(int q, mrb_tbl_desc d, int bags, int rows, ref int next_index);
      mrb_job j = new();
      j.queue = q;
      j.table_id = 40;
      j.pool = TbPoolSum;
      j.order = TbOrderArrival;
      j.out_fmt = TbOutBf16;
      j.tag = $urandom;

      // an odd multiplier permutes the row numbers modulo a power of two
      for (int b = 0; b < bags; b++) begin
        longint picks[$];
        for (int i = 0; i < rows; i++) begin
          picks.push_back(longint'((64'(next_index) * 64'd2_654_435_761 + 64'(seed)) % d.rows));
          next_index++;
        end
        j.add_bag(picks);
      end
      return j;
    endfunction

    // leading bags of a queue whose last row beat came before the given cycle, at least those that had left by then
    function int bags_left_by(longint unsigned last_beat_max[$], longint unsigned at);
      int count = 0;
      while (count < last_beat_max.size() && last_beat_max[count] < at) count++;
      return count;
    endfunction

    // A bag is in flight from its dispatch, which comes before its first row read, until its vector leaves, which
    // comes after its last row beat. A lower-level queue with no bag in flight takes its kept slot while level 3
    // waits, and the bags in flight never use the slots kept for the queues that have none.
    task test_sched_priority();
      localparam int Slots = 128;
      localparam int Queues = 16;
      localparam int Levels = 3;
      localparam int RowsPerBag = 16;
      mrb_tbl_desc d;
      mrb_job jobs[Levels];
      string names[Levels] = '{"level 3", "level 2", "level 0"};
      int bag_counts[Levels] = '{300, 80, 30};
      int next_index = 0;
      int held;
      int owner_queue[longint];
      int owner_bag[longint];
      longint unsigned first_read[Levels][$];
      longint unsigned last_beat[Levels][$];
      longint unsigned last_beat_max[Levels][$];
      int beats[Levels][$];
      int row_beats;
      bit seen_middle = 0;
      bit seen_low = 0;
      max_cycles = 4_000_000;
      start_block();
      sched_table(d, 512);
      row_beats = row_size(d.fmt, d.dim) / 64;
      for (int p = 0; p < 2; p++) begin
        mem[p].logging = 1;
        mem[p].ar_log.delete();
        mem[p].beat_log.delete();
      end

      // queues 3 to 15 never have a bag, so each keeps a slot and a queue holds at most the rest
      held = Slots - (Queues - Levels);
      u_host.queue_setup(0, 4, 3, 1, 0);
      u_host.queue_setup(1, 4, 2, 1, 0);
      u_host.queue_setup(2, 4, 0, 1, 0);
      foreach (jobs[q]) begin
        jobs[q] = distinct_job(q, d, bag_counts[q], RowsPerBag, next_index);
        for (int b = 0; b < jobs[q].num_bags(); b++)
          for (longint unsigned i = jobs[q].offsets[b]; i < jobs[q].offsets[b+1]; i++) begin
            owner_queue[jobs[q].indices[i]] = q;
            owner_bag[jobs[q].indices[i]] = b;
          end
      end
      u_host.job(jobs[0]);
      while (jobs[0].next_bag < 50) @(posedge clk);
      u_host.job(jobs[2]);
      u_host.job(jobs[1]);
      for (int p = 0; p < 2; p++) mem[p].start_window();

      // the ports stay full under level 3 until the first lower-level vector
      while (!(seen_middle && seen_low) && sb.outstanding() != 0) begin
        @(posedge clk);
        if (!seen_middle && jobs[1].next_bag > 0) begin
          seen_middle = 1;
          for (int p = 0; p < 2; p++) mem[p].measuring = 0;
          tb_note($sformatf("level 2 first vector with %0d level 3 bags not yet output", bags_left(jobs[0])));
          for (int p = 0; p < 2; p++)
            if (mem[p].utilization() < 0.90)
              tb_error($sformatf("port %0d used %0.1f%% of read-beat slots under level 3, so the ports did not limit it",
                                 p, 100.0 * mem[p].utilization()));
        end
        if (!seen_low && jobs[2].next_bag > 0) begin
          seen_low = 1;
          tb_note($sformatf("level 0 first vector with %0d level 3 and %0d level 2 bags not yet output",
                            bags_left(jobs[0]), bags_left(jobs[1])));
        end
      end
      drain(3_000_000);
      check_completion_counts();
      for (int p = 0; p < 2; p++) mem[p].logging = 0;

      // first row read and last row beat of every bag
      foreach (jobs[q]) begin
        for (int b = 0; b < jobs[q].num_bags(); b++) begin
          first_read[q].push_back('1);
          last_beat[q].push_back(0);
          beats[q].push_back(0);
        end
      end
      for (int p = 0; p < 2; p++) begin
        rd_access_t reads[$] = mem[p].ar_log;
        rd_access_t returns[$] = mem[p].beat_log;
        foreach (reads[i]) begin
          longint row;
          if (reads[i].addr < d.base) continue;
          row = longint'((reads[i].addr - d.base) / longint'(d.stride));
          if (!owner_queue.exists(row)) continue;
          if (reads[i].cycle < first_read[owner_queue[row]][owner_bag[row]])
            first_read[owner_queue[row]][owner_bag[row]] = reads[i].cycle;
        end
        foreach (returns[i]) begin
          longint row;
          if (returns[i].addr < d.base) continue;
          row = longint'((returns[i].addr - d.base) / longint'(d.stride));
          if (!owner_queue.exists(row)) continue;
          beats[owner_queue[row]][owner_bag[row]]++;
          if (returns[i].cycle > last_beat[owner_queue[row]][owner_bag[row]])
            last_beat[owner_queue[row]][owner_bag[row]] = returns[i].cycle;
        end
      end
      foreach (jobs[q]) begin
        longint unsigned running = 0;
        for (int b = 0; b < jobs[q].num_bags(); b++) begin
          if (beats[q][b] < RowsPerBag * row_beats)
            tb_error($sformatf("%s bag %0d: %0d row beats read, %0d expected", names[q], b, beats[q][b],
                               RowsPerBag * row_beats));
          if (last_beat[q][b] > running) running = last_beat[q][b];
          last_beat_max[q].push_back(running);
        end
      end

      // a queue still has a bag to dispatch while fewer of its bags have left than its count less the slots it can hold
      for (int q = 1; q < Levels; q++) begin
        int waiting = bag_counts[0] - held - bags_left_by(last_beat_max[0], first_read[q][0]);
        tb_note($sformatf("%s first row read at %0d with at least %0d level 3 bags to dispatch", names[q],
                          first_read[q][0], waiting));
        if (waiting <= 0)
          tb_error($sformatf("%s got its first bag only after level 3 had dispatched its last, not in its kept slot",
                             names[q]));
      end

      // bags surely in flight at each first row read
      begin
        int most = 0;
        longint unsigned most_at = 0;
        foreach (jobs[q])
          foreach (first_read[q][b]) begin
            longint unsigned at = first_read[q][b];
            int count = 0;
            foreach (jobs[k])
              foreach (first_read[k][i]) if (first_read[k][i] <= at && last_beat[k][i] >= at) count++;
            if (count > most) begin
              most = count;
              most_at = at;
            end
          end
        tb_note($sformatf("at most %0d bags surely in flight, at %0d, of the %0d that the kept slots leave", most,
                          most_at, held));
        if (most > held)
          tb_error($sformatf("%0d bags in flight at %0d, more than the %0d slots not kept for the %0d idle queues", most,
                             most_at, held, Queues - Levels));
      end
    endtask

    // row shares follow the weights within one level, for bags of different sizes
    task test_sched_weights();
      mrb_tbl_desc d;
      mrb_job jobs[$];
      longint rows[$];
      int weights[$] = '{1, 2, 4, 7};
      int sizes_lo[$] = '{32, 8, 12, 16};
      int sizes_hi[$] = '{32, 40, 12, 16};
      int tail = 150;
      longint warm = 6000;
      longint window = 36_000;
      void'($value$plusargs("SCHED_WINDOW=%d", window));
      max_cycles = 8_000_000;
      start_block();
      sched_table(d);

      // enough bags that every queue stays backlogged through the warm-up and the window
      for (int q = 0; q < 4; q++) begin
        real needed = real'(warm + window) * weights[q] / 14.0 * 1.15;
        u_host.queue_setup(q, 4, 1, weights[q], 0);
        jobs.push_back(sched_job(q, d, int'(needed * 2 / (sizes_lo[q] + sizes_hi[q])) + 140, sizes_lo[q], sizes_hi[q],
                                 tail));
      end
      foreach (jobs[q]) u_host.job(jobs[q]);

      // a vector leaves long after its grant, so the slots turn over before the window opens
      wait_rows(jobs, warm);
      measure_rows("weights 1:2:4:7", jobs, window, tail, rows);
      check_shares("weights 1:2:4:7", '{0, 1, 2, 3}, weights, rows);
      drain(6_000_000);
      check_completion_counts();
    endtask

    // pause, resume and reweight one queue while three others run
    task test_sched_change();
      mrb_tbl_desc d;
      mrb_job jobs[$];
      mrb_job others[$];
      longint rows[$];
      int weights[$] = '{1, 2, 2, 3};
      int sizes_lo[$] = '{24, 8, 16, 20};
      int sizes_hi[$] = '{24, 40, 16, 20};
      int phase_weights[4][4] = '{'{1, 2, 2, 3}, '{1, 2, 2, 0}, '{1, 2, 2, 3}, '{1, 2, 2, 6}};
      int tail = 150;
      int at_pause;
      int after_pause;
      longint per_weight = 1500;
      longint settle = 4000;
      void'($value$plusargs("SCHED_WINDOW=%d", per_weight));
      max_cycles = 16_000_000;
      start_block();
      sched_table(d);

      // each window has per_weight rows for each unit of its weight sum
      for (int q = 0; q < 4; q++) begin
        real needed = 0.0;
        foreach (phase_weights[k]) begin
          int sum = phase_weights[k][0] + phase_weights[k][1] + phase_weights[k][2] + phase_weights[k][3];
          needed += real'(sum * per_weight + settle) * phase_weights[k][q] / sum;
        end
        u_host.queue_setup(q, 4, 0, weights[q], 0);
        jobs.push_back(sched_job(q, d, int'(needed * 1.15 * 2 / (sizes_lo[q] + sizes_hi[q])) + 140, sizes_lo[q],
                                 sizes_hi[q], tail));
      end
      for (int q = 0; q < 3; q++) others.push_back(jobs[q]);
      foreach (jobs[q]) u_host.job(jobs[q]);
      wait_rows(jobs, settle);
      measure_rows("all running", jobs, 8 * per_weight, tail, rows);
      check_shares("all running", '{0, 1, 2, 3}, weights, rows);

      // only the bags already dispatched may leave after the pause, and they hold at most 128 slots
      u_host.queue_pause(3, 1, 0, weights[3]);
      at_pause = jobs[3].next_bag;
      wait_rows(others, settle);
      measure_rows("queue 3 paused", others, 5 * per_weight, tail, rows);
      check_shares("queue 3 paused", '{0, 1, 2}, '{1, 2, 2}, rows);
      after_pause = jobs[3].next_bag - at_pause;
      tb_note($sformatf("paused queue output %0d bags after the pause", after_pause));
      if (after_pause > 128) tb_error($sformatf("paused queue output %0d bags after the pause", after_pause));

      u_host.queue_pause(3, 0, 0, weights[3]);
      wait_rows(jobs, settle);
      measure_rows("queue 3 resumed", jobs, 8 * per_weight, tail, rows);
      check_shares("queue 3 resumed", '{0, 1, 2, 3}, weights, rows);

      weights[3] = 6;
      u_host.queue_pause(3, 0, 0, weights[3]);
      wait_rows(jobs, settle);
      measure_rows("queue 3 reweighted", jobs, 11 * per_weight, tail, rows);
      check_shares("queue 3 reweighted", '{0, 1, 2, 3}, weights, rows);
      drain(8_000_000);
      check_completion_counts();
    endtask

    // commit while allocating fills of the old version are in flight
    task test_commit_mshr();
      mrb_tbl_desc d;
      mrb_tbl_desc current;
      mrb_job late[$];
      longint late_version[$];
      logic [31:0] hits;
      logic [31:0] merged;
      int hot = 16;
      start_block();
      for (int p = 0; p < 2; p++) begin
        mem[p].latency = 800;
        mem[p].jitter = 64;
      end
      make_table(30, TbFmtFp32, 32, 256, 0, d, 0);
      current = d;
      setup_queues(8, 4);
      for (int round = 0; round < 6; round++) begin
        int range;
        int reads_before;
        mrb_tbl_desc next;
        longint version;
        watch_range(current.base, current.rows * longint'(current.stride), range);
        for (int q = 0; q < 4; q++) u_host.job(uniform_job(q, 30, hot, 24, 4, 12, q % 2 == 0 ? TbOrderArrival : TbOrderDeterministic));

        // the second touch of a hot row allocates, so wait past one read per hot row
        reads_before = read_ranges[range].reads;
        while (read_ranges[range].reads < hot + 4 + round % 3) @(posedge clk);
        fork
          commit_fresh(30, current, next, version);
          begin
            longint unsigned bytes = current.rows * longint'(current.stride);
            int in_flight;
            do @(posedge clk);
            while (!(apb_req.psel && apb_req.pwrite && apb_req.paddr == u_host.RegCommit));
            in_flight = mem[0].reads_in(current.base, bytes) + mem[1].reads_in(current.base, bytes);
            tb_note($sformatf("round %0d: %0d reads of the old version outstanding at the COMMIT write", round,
                              in_flight));
            if (in_flight == 0) tb_error($sformatf("round %0d: no read of the old version outstanding at the commit",
                                                   round));
          end
        join
        current = next;
        for (int q = 4; q < 8; q++) begin
          mrb_job j = uniform_job(q, 30, hot, 16, 4, 12, q % 2 == 0 ? TbOrderArrival : TbOrderDeterministic);
          u_host.job(j);
          late.push_back(j);
          late_version.push_back(version);
        end
        repeat (urand_range(0, 600)) @(posedge clk);
      end
      drain(2_000_000);
      check_completion_counts();
      foreach (late[i])
        if (late[i].first_version < late_version[i])
          tb_error($sformatf("job posted after the acknowledge of version %0d read version %0d", late_version[i],
                             late[i].first_version));
      u_host.read_counter(5, hits);
      u_host.read_counter(7, merged);
      tb_note($sformatf("rows served from the cache %0d, merged into fills %0d", hits, merged));
      if (hits == 0 && merged == 0) tb_error("no row was served from the cache or merged, so no fill allocated");
    endtask

    // row reads of both ports in one range, in cycle order, as (cycle, address) pairs
    function void range_accesses(bit beats, longint unsigned lo, longint unsigned hi, ref rd_access_t found[$]);
      found.delete();
      for (int p = 0; p < 2; p++) begin
        rd_access_t log[$] = beats ? mem[p].beat_log : mem[p].ar_log;
        foreach (log[i]) if (log[i].addr >= lo && log[i].addr < hi) found.push_back(log[i]);
      end
      found.sort() with (item.cycle);
    endfunction

    // With a cap of one bag in flight, a bag that still receives its row after the acknowledge was in flight at
    // it, so every later bag is dispatched after the acknowledge and must read the new version.
    task test_commit_next_bag();
      localparam int Rounds = 8;
      mrb_tbl_desc versions[$];
      longint unsigned acked_at[$];
      mrb_job j = new();
      int switched = 0;
      start_block();
      for (int p = 0; p < 2; p++) begin
        mem[p].latency = 60;
        mem[p].jitter = 40;
        mem[p].logging = 1;
        mem[p].ar_log.delete();
        mem[p].beat_log.delete();
      end
      begin
        mrb_tbl_desc d;
        make_table(33, TbFmtFp32, 16, 4_194_304, 0, d, 0);
        versions.push_back(d);
      end
      u_host.queue_setup(0, 4, 0, 1, 1);

      // one-row bags of distinct rows, so each bag makes exactly one single-beat read
      j.queue = 0;
      j.table_id = 33;
      j.pool = TbPoolSum;
      j.order = TbOrderDeterministic;
      j.out_fmt = TbOutFp32;
      j.tag = $urandom;
      for (int b = 0; b < 400; b++) j.add_bag({longint'((64'(b) * 64'd2_654_435_761 + 64'(seed)) % 4_194_304)});
      u_host.job(j);

      for (int round = 0; round < Rounds; round++) begin
        mrb_tbl_desc next;
        longint version;
        repeat (urand_range(200, 900)) @(posedge clk);
        commit_fresh(33, versions[$], next, version);
        acked_at.push_back(cycle);
        versions.push_back(next);
      end
      if (j.next_bag >= j.num_bags()) tb_error("the job ended before the last commit");
      drain();
      check_completion_counts();

      for (int round = 0; round < Rounds; round++) begin
        mrb_tbl_desc old = versions[round];
        longint unsigned old_lo = old.base;
        longint unsigned old_hi = old.base + old.rows * longint'(old.stride);
        rd_access_t reads[$];
        rd_access_t late[$];
        longint unsigned in_flight_beat = 0;
        bit old_in_flight = 0;

        // the first row beat of any version after the acknowledge was seen
        foreach (versions[v]) begin
          rd_access_t found[$];
          longint unsigned lo = versions[v].base;
          range_accesses(1, lo, lo + versions[v].rows * longint'(versions[v].stride), found);
          foreach (found[i])
            if (found[i].cycle > acked_at[round]) begin
              if (in_flight_beat == 0 || found[i].cycle < in_flight_beat) begin
                in_flight_beat = found[i].cycle;
                old_in_flight = v == round;
              end
              break;
            end
        end
        if (in_flight_beat == 0) begin
          tb_error($sformatf("round %0d: no row read after the acknowledge at %0d", round, acked_at[round]));
          continue;
        end
        if (old_in_flight) switched++;

        range_accesses(0, old_lo, old_hi, reads);
        foreach (reads[i]) if (reads[i].cycle > in_flight_beat) late.push_back(reads[i]);
        if (late.size() != 0)
          tb_error($sformatf("round %0d: %0d reads of version %0d after %0d, first at %0d (0x%0h), %s %0d",
                             round, late.size(), round + 1, in_flight_beat, late[0].cycle, late[0].addr,
                             "where the bag in flight took its row, acknowledge seen at", acked_at[round]));
      end
      tb_note($sformatf("%0d of %0d commits met a bag of the old version in flight", switched, Rounds));
      if (switched == 0) tb_error("no commit met a bag of the old version in flight");
      for (int p = 0; p < 2; p++) mem[p].logging = 0;
    endtask

    // rows whose lines share one cache set, for set pressure
    function void rows_in_set(int t, int rows, int set, int count, ref longint picked[$]);
      int width = $clog2(MrbDefaultCfg.cache_sets);
      picked.delete();
      for (int r = 0; r < rows && picked.size() < count; r++)
        if (int'(mrb_cache_pkg::base_set(6'(t), 32'(r), width)) == set) picked.push_back(r);
    endfunction

    // rows of the set whose read now outstanding is not their first, so the cache allocates them into the full set
    function int set_fills(mrb_tbl_desc d, longint set_rows[$], int set_ranges[$]);
      int count = 0;
      foreach (set_rows[i])
        if (read_ranges[set_ranges[i]].reads >= 2 &&
            mem[0].reads_in(d.row_addr(set_rows[i]), d.stride) + mem[1].reads_in(d.row_addr(set_rows[i]), d.stride) != 0)
          count++;
      return count;
    endfunction

    // row patch to a line of a set under eviction pressure
    task test_patch_evict();
      mrb_tbl_desc d;
      logic [31:0] hits;
      int rows = 1 << 16;
      int first_set = int'($urandom % MrbDefaultCfg.cache_sets);
      start_block();
      make_table(31, TbFmtFp32, 32, rows, 0, d, 0);
      setup_queues(6, 4);
      for (int round = 0; round < 3; round++) begin
        longint set_rows[$];
        int set_ranges[$];
        longint target;
        int set = (first_set + 37 * round) % MrbDefaultCfg.cache_sets;
        int locked_cycles = 0;
        int fill_cycles = 0;
        bit patched = 0;
        rows_in_set(31, rows, set, 24, set_rows);
        if (set_rows.size() < 24) begin
          tb_error($sformatf("only %0d rows of table 31 fall in set %0d", set_rows.size(), set));
          break;
        end
        target = set_rows.pop_front();
        foreach (set_rows[i]) begin
          int range;
          watch_range(d.row_addr(set_rows[i]), d.stride, range);
          set_ranges.push_back(range);
        end
        fork
          begin
            for (int wave = 0; wave < 4; wave++) begin
              for (int q = 0; q < 4; q++) begin
                mrb_job j = new();
                j.queue = q;
                j.table_id = 31;
                j.order = q % 2 == 0 ? TbOrderArrival : TbOrderDeterministic;
                j.out_fmt = TbOutFp32;
                j.tag = $urandom;
                // the patched row once per bag, so each bag reads it old or new
                for (int b = 0; b < 20; b++) begin
                  longint picks[$];
                  int n = urand_range(3, 10);
                  picks.push_back(target);
                  for (int i = 0; i < n; i++) picks.push_back(set_rows[$urandom % set_rows.size()]);
                  picks.shuffle();
                  j.add_bag(picks);
                end
                u_host.job(j);
              end
              repeat (urand_range(300, 900)) @(posedge clk);
            end
          end
          begin
            bit [7:0] data[] = new[row_size(d.fmt, d.dim)];
            longint unsigned start;
            repeat (urand_range(1200, 2500)) @(posedge clk);
            start = cycle;
            while (set_fills(d, set_rows, set_ranges) == 0 && cycle - start < 20_000) @(posedge clk);
            foreach (data[i]) data[i] = (i % 4 == 3) ? 8'h41 : 8'($urandom);
            u_host.row_patch(31, target, data);
            patched = 1;
          end

          // fills into the set seen at the memory while the row is locked
          begin
            bit locked = 0;
            while (!patched) begin
              @(posedge clk);
              if (apb_req.psel && apb_req.penable && apb_req.pwrite && apb_rsp.pready === 1'b1 &&
                  apb_req.paddr == u_host.RegLockCmd)
                locked = apb_req.pwdata[9:8] == 2'd1;
              if (locked) begin
                locked_cycles++;
                if (set_fills(d, set_rows, set_ranges) != 0) fill_cycles++;
              end
            end
          end
        join
        tb_note($sformatf("set %0d row %0d: a fill into the set outstanding in %0d of %0d locked cycles", set, target,
                          fill_cycles, locked_cycles));
        if (fill_cycles == 0)
          tb_error($sformatf("no fill into set %0d was outstanding while row %0d was locked", set, target));
        for (int q = 4; q < 6; q++) begin
          mrb_job j = new();
          j.queue = q;
          j.table_id = 31;
          j.order = TbOrderDeterministic;
          j.tag = $urandom;
          for (int b = 0; b < 8; b++) j.add_bag({target, set_rows[b], set_rows[b+8]});
          u_host.job(j);
        end
        drain();
      end
      check_completion_counts();
      u_host.read_counter(5, hits);
      tb_note($sformatf("rows served from the cache %0d", hits));
      if (hits == 0) tb_error("no row was served from the cache, so the set saw no allocation");
    endtask

    // a row element for repeat_row: most sums of 65,535 copies overflow binary32, some land next to its largest value
    function bit [31:0] large_element(int i, bit [31:0] ordinary);
      bit sign = 1'($urandom);
      case (i % 4)
        0: return {sign, 8'(urand_range(242, 254)), 23'($urandom)};
        1: return {sign, 31'(r2f(3.4028234663852886e38 / 65535.0 * (1.0 + real'(urand_range(-8, 8)) / 262144.0)))};
        2: return {sign, 8'(urand_range(224, 230)), 23'($urandom)};
        default: return ordinary;
      endcase
    endfunction

    // one row 65,535 times in a bag, SUM and MEAN in both orders
    task test_repeat_row();
      mrb_tbl_desc d;
      int first = $urandom % 60;
      max_cycles = 6_000_000;
      start_block();
      make_table(3, TbFmtFp32, 16, 64, 0, d);
      setup_queues(4);
      for (int q = 0; q < 4; q++) begin
        mrb_job j = new();
        longint picks[$];
        longint row = first + q;
        for (int i = 0; i < d.dim; i++) begin
          longint unsigned addr = d.row_addr(row) + 4 * i;
          store.write32(addr, large_element(i, store.read32(addr)));
        end
        j.queue = q;
        j.table_id = 3;
        j.pool = q < 2 ? TbPoolSum : TbPoolMean;
        j.order = q % 2 == 0 ? TbOrderDeterministic : TbOrderArrival;
        j.out_fmt = TbOutFp32;
        j.tag = $urandom;
        for (int i = 0; i < 65535; i++) picks.push_back(row);
        j.add_bag(picks);
        j.add_bag({row, row});
        u_host.job(j);
      end
      drain(5_500_000);
      check_completion_counts();
      if (sb.vectors_checked != 8) tb_error($sformatf("%0d vectors checked, 8 expected", sb.vectors_checked));
    endtask

    // a stream of one-bag jobs on one queue
    task test_job_stream();
      int count = 64;
      int skip = 10;
      mrb_tbl_desc d;
      mrb_job jobs[$];
      longint unsigned first_cycle;
      real per_job;
      int bound;
      start_block();
      target_memory();
      bound = 2 * (mem[0].latency + mem[0].jitter) + 96;
      void'($value$plusargs("JOB_BOUND=%d", bound));
      make_table(21, TbFmtBf16, 128, 4_194_304, 0, d, 0);
      setup_queues(1, 8);
      for (int k = 0; k < count; k++) jobs.push_back(uniform_job(0, 21, d.rows, 1, 8, 8));
      foreach (jobs[k]) u_host.job(jobs[k]);

      // the first records include the start-up, so the rate is taken between later ones
      while (sb.jobs_done[0] < skip && sb.outstanding() != 0) @(posedge clk);
      first_cycle = cycle;
      while (sb.jobs_done[0] < count && sb.outstanding() != 0) @(posedge clk);
      if (sb.jobs_done[0] < count) tb_error($sformatf("%0d of %0d records seen", sb.jobs_done[0], count));
      per_job = real'(cycle - first_cycle) / real'(count - skip);
      $display("job_stream cycles_per_job=%0.1f (bound %0d, memory latency %0d to %0d)", per_job, bound,
               mem[0].latency, mem[0].latency + mem[0].jitter);
      if (per_job > real'(bound)) tb_error($sformatf("%0.1f cycles per one-bag job, bound %0d", per_job, bound));
      drain();
      check_completion_counts();
    endtask

    // one bag of distinct rows, which one pipe and its port serve alone
    task test_lone_bag();
      mrb_tbl_desc d;
      mrb_job j = new();
      longint picks[$];
      longint unsigned start;
      longint unsigned beats[2];
      longint unsigned expected_beats;
      int rows = 16_384;
      int target_pct = 90;
      int port;
      void'($value$plusargs("LONE_TARGET=%d", target_pct));
      void'($value$plusargs("LONE_ROWS=%d", rows));
      start_block();
      target_memory();
      make_table(22, TbFmtBf16, 128, 4_194_304, 0, d, 0);
      setup_queues(1);

      // an odd step over a power-of-two row count visits distinct rows
      start = longint'($urandom) % d.rows;
      for (int i = 0; i < rows; i++) picks.push_back(longint'((start + longint'(i) * 64'd2_654_435_761) % d.rows));
      j.queue = 0;
      j.table_id = 22;
      j.out_fmt = TbOutBf16;
      j.tag = $urandom;
      j.add_bag(picks);
      u_host.job(j);
      expected_beats = longint'(rows) * longint'(d.stride / 64);

      while (mem[0].beats_total + mem[1].beats_total < 4000 && sb.outstanding() != 0) @(posedge clk);
      for (int p = 0; p < 2; p++) begin
        beats[p] = mem[p].beats_total;
        mem[p].start_window();
      end
      while (mem[0].beats_total - beats[0] < expected_beats * 3 / 4 - 4000 &&
             mem[1].beats_total - beats[1] < expected_beats * 3 / 4 - 4000 && sb.outstanding() != 0)
        @(posedge clk);
      for (int p = 0; p < 2; p++) mem[p].measuring = 0;
      port = mem[1].beats_window > mem[0].beats_window ? 1 : 0;
      $display("lone_bag port%0d_util=%0.2f (target %0d%%, window %0d cycles, %0d beats on the other port)", port,
               mem[port].utilization(), target_pct, mem[port].cycles_window, mem[1-port].beats_window);
      if (mem[port].beats_total - beats[port] < expected_beats / 2)
        tb_error($sformatf("only %0d read beats on port %0d in the window", mem[port].beats_total - beats[port], port));
      if (mem[port].utilization() * 100.0 < real'(target_pct))
        tb_error($sformatf("port %0d used %0.1f%% of read-beat slots for one bag, target %0d%%", port,
                           100.0 * mem[port].utilization(), target_pct));
      drain(1_000_000);
      check_completion_counts();
      if (sb.vectors_checked != 1) tb_error($sformatf("%0d vectors checked, 1 expected", sb.vectors_checked));
    endtask

    function automatic bit job_reads_row(mrb_job j, longint row);
      foreach (j.indices[i]) if (j.indices[i] == row) return 1'b1;
      return 1'b0;
    endfunction

    // SLVERR inside a burst while the same table is committed
    task test_slverr_commit();
      mrb_tbl_desc d;
      mrb_tbl_desc current;
      mrb_job first_failed;
      mrb_job posted[$];
      longint bad_rows[$] = '{77, 200};
      int bad_offsets[$] = '{64, 320};
      int error_slack = 12;
      mrb_job trailing;
      start_block();
      for (int p = 0; p < 2; p++) begin
        mem[p].jitter = 8;
        mem[p].interleave_pct = 0;
        mem[p].rgap_pct = 0;
      end
      make_table(32, TbFmtFp32, 128, 1024, 0, d, 0);
      current = d;
      setup_queues(3, 4);
      for (int round = 0; round < 3; round++) begin
        mrb_tbl_desc next;
        longint version;
        longint unsigned setup_cycle;
        longint unsigned release_cycle;
        longint unsigned error_cycle;
        int logged[2];
        mrb_job j = new();
        longint unsigned held_addr;

        // A row read by the last round's trailing job may still sit in the cache, and a cached row never meets its
        // error beat, so the bad rows move past those rows.
        if (trailing != null)
          foreach (bad_rows[i])
            while (job_reads_row(trailing, bad_rows[i]) || bad_rows[i] == 500 || bad_rows[i] == bad_rows[1-i])
              bad_rows[i] = (bad_rows[i] + 1) % longint'(current.rows);

        // a 4 KiB boundary 128 bytes into the row would make the error beat the last of a two-beat burst
        while (((current.row_addr(bad_rows[0]) + 128) & 64'hfff) == 0) bad_rows[0]++;
        held_addr = current.row_addr(bad_rows[0]) + bad_offsets[0];

        // beat 1 of the first burst and beat 1 of the second burst
        foreach (bad_rows[i]) store.add_error(current.row_addr(bad_rows[i]) + bad_offsets[i], 64, AxiRespSlvErr);
        for (int p = 0; p < 2; p++) begin
          mem[p].hold(held_addr, 64);
          logged[p] = mem[p].error_beats.size();
        end
        j.queue = 0;
        j.table_id = 32;
        j.order = round % 2 == 0 ? TbOrderDeterministic : TbOrderArrival;
        j.tag = 32'h5e1e_0000 + round;
        for (int b = 0; b < 40; b++) begin
          longint picks[$];
          for (int i = 0; i < 6; i++) picks.push_back(longint'($urandom % 1024));
          foreach (picks[i]) if (picks[i] == bad_rows[0] || picks[i] == bad_rows[1]) picks[i] = 500;
          if (b % 7 == 3) picks[b%6] = bad_rows[b%2];
          j.add_bag(picks);
        end
        u_host.job(j);
        posted.push_back(j);
        u_host.job(uniform_job(1, 32, current.rows, 20, 1, 8));

        // the burst with the error beat waits in the memory until the COMMIT write starts
        stage_fresh(32, current, next);
        setup_cycle = cycle;
        while (mem[0].held_ready() + mem[1].held_ready() == 0 && cycle - setup_cycle < 100_000) @(posedge clk);
        if (mem[0].held_ready() + mem[1].held_ready() == 0) tb_error("the row with the error beat was never read");
        fork
          u_host.tbl_commit(32, version);
          begin
            do @(posedge clk);
            while (!(apb_req.psel && apb_req.pwrite && apb_req.paddr == u_host.RegCommit));
            setup_cycle = cycle;
            repeat (2 * round) @(posedge clk);
            release_cycle = cycle;
            for (int p = 0; p < 2; p++) mem[p].release_hold();
          end
        join
        current = next;
        trailing = uniform_job(2, 32, current.rows, 20, 1, 8);
        u_host.job(trailing);
        drain();
        for (int p = 0; p < 2; p++) mem[p].end_hold();

        // The memory log shows whether the error beat met the commit. The release comes 2 * round cycles after the
        // COMMIT write, so the slack runs from the release.
        error_cycle = 0;
        for (int p = 0; p < 2; p++)
          for (int i = logged[p]; i < mem[p].error_beats.size(); i++)
            if (mem[p].error_beats[i].addr == held_addr && !mem[p].error_beats[i].last &&
                (error_cycle == 0 || mem[p].error_beats[i].cycle < error_cycle))
              error_cycle = mem[p].error_beats[i].cycle;
        tb_note($sformatf("round %0d: COMMIT write set up at %0d, SLVERR beat at %0d", round, setup_cycle,
                          error_cycle));
        if (error_cycle == 0) tb_error($sformatf("round %0d: no SLVERR beat inside a burst was returned", round));
        else if (error_cycle < setup_cycle || error_cycle > release_cycle + error_slack)
          tb_error($sformatf("round %0d: SLVERR beat at %0d, outside %0d cycles from the release at %0d (COMMIT at %0d)",
                             round, error_cycle, error_slack, release_cycle, setup_cycle));
      end
      check_completion_counts();
      foreach (posted[i])
        if (posted[i].lowest_row_error >= 0) begin
          first_failed = posted[i];
          break;
        end
      if (first_failed == null) tb_error("no bag read a row that returned SLVERR");
      else expect_error_regs(0, CodeRowRead, first_failed.lowest_row_error, first_failed.tag);
    endtask

    function longint unsigned range_beats(int ranges[NumPorts]);
      longint unsigned beats = 0;
      for (int p = 0; p < NumPorts; p++) beats += mem[p].beat_ranges[ranges[p]].beats;
      return beats;
    endfunction

    task wait_range_beats(int ranges[NumPorts], longint unsigned beats, string what);
      longint unsigned start = cycle;
      while (range_beats(ranges) < beats && cycle - start < 20_000) @(posedge clk);
      if (range_beats(ranges) < beats) tb_error($sformatf("%s: %0d of %0d beats returned", what, range_beats(ranges), beats));
    endtask

    // A deterministic row whose first beats wait in the reorder window and drain once its bag's head reaches it,
    // while the memory holds its last beats until the window has handed out its buffers again. Deterministic
    // filler bags with a wide return jitter keep the window busy, and the held beats return at a random point while
    // a second batch of filler fills it. A warm-up of the same traffic uses every window buffer once before the
    // first round.
    task test_window_split_row();
      localparam int Rounds = 6;
      mrb_tbl_desc d;
      mrb_tbl_desc filler;
      longint version;
      longint unsigned page;
      int bags = 0;
      start_block();

      // rows 16k + 15 cross a 4 KiB boundary after their second beat
      d = new();
      d.fmt = TbFmtFp32;
      d.dim = 64;
      d.rows = 4096;
      d.stride = 256;
      page = (table_heap + 4095) & ~64'hfff;
      d.base = page + 128;
      table_heap = page + d.rows * 256 + 4096;
      void'(store.add_region(d.base, d.rows, d.stride, d.dim, d.fmt, 0, {$urandom, $urandom}));
      u_host.tbl_load(1, d, version);
      make_table(2, TbFmtFp32, 64, 4096, 0, filler);
      setup_queues(8);
      for (int p = 0; p < NumPorts; p++) mem[p].jitter = 1500;
      for (int q = 1; q < 8; q++) begin
        u_host.job(random_job(q, 2, filler, 16, 16, urand_range(0, 3), TbOrderDeterministic));
        bags += 16;
      end
      drain(100_000);

      for (int round = 0; round < Rounds; round++) begin
        longint split = 32 * round + 15;
        longint unsigned head_addr = d.row_addr(split);
        longint unsigned tail_addr = head_addr + 128;
        int first_beats[NumPorts];
        int lead_beats[NumPorts];
        int tail_beats[NumPorts];
        mrb_job j = new();
        j.queue = 0;
        j.table_id = 1;
        j.pool = TbPoolSum;
        j.order = TbOrderDeterministic;
        j.out_fmt = TbOutFp32;
        j.tag = $urandom;
        j.add_bag({split + 1, split});

        // hold the leading row and the split row's last two beats
        for (int p = 0; p < NumPorts; p++) begin
          mem[p].hold(tail_addr, 384);
          first_beats[p] = mem[p].count_beats(head_addr, 128);
          lead_beats[p] = mem[p].count_beats(tail_addr + 128, 256);
          tail_beats[p] = mem[p].count_beats(tail_addr, 128);
        end
        u_host.job(j);
        bags++;
        wait_range_beats(first_beats, 2, $sformatf("round %0d, first beats of row %0d", round, split));

        // the leading row returns, so the window drains the split row's first beats
        for (int p = 0; p < NumPorts; p++) mem[p].hold(tail_addr, 128);
        wait_range_beats(lead_beats, 4, $sformatf("round %0d, row %0d", round, split + 1));

        // two batches of filler, the held beats returning while the second one arrives
        for (int batch = 0; batch < 2; batch++) begin
          for (int q = 1; q < 8; q++) begin
            u_host.job(random_job(q, 2, filler, 8, 16, urand_range(0, 3), TbOrderDeterministic));
            bags += 8;
          end
          repeat (batch == 0 ? urand_range(1000, 2500) : urand_range(300, 1200)) @(posedge clk);
        end
        if (range_beats(tail_beats) != 0) tb_error($sformatf("round %0d: held beats of row %0d returned", round, split));
        for (int p = 0; p < NumPorts; p++) mem[p].release_hold();
        wait_range_beats(tail_beats, 2, $sformatf("round %0d, last beats of row %0d", round, split));
        for (int p = 0; p < NumPorts; p++) mem[p].end_hold();
        drain(100_000);
      end
      check_completion_counts();
      if (sb.vectors_checked != bags) tb_error($sformatf("%0d vectors checked, %0d expected", sb.vectors_checked, bags));
    endtask

    // A queue with no segment in the optimizer finds the kept space, so its segments can run one at a time.
    // Each needs a lock, its row and gradient reads, two writes and their B responses, about ten dependent
    // accesses at 1 to 6 cycles and the optimizer pipeline, so 500 cycles per segment of dimension up to 128
    // and 1,000 per segment of dimension 512 (32 beats per vector) are allowed, plus 3,000 cycles per job for
    // its descriptor, offsets and record.
    localparam int KeepJobCycles = 3000;
    localparam int KeepSegmentCycles = 500;
    localparam int KeepWideSegmentCycles = 1000;

    // With reads of up to 1,032 cycles, a job waits for its descriptor, offsets and indices, and a lone segment
    // for its rows entry, its gradient vectors, its row and state reads and the B responses of its writes,
    // so 6,000 cycles are allowed per job and per segment.
    localparam int KeepSlowLatency = 1000;
    localparam int KeepSlowCycles = 6000;

    bit keep_stop;
    mrb_job keep_jobs[$];

    function longint unsigned keep_bound(mrb_job jobs[$], int segment_cycles);
      longint unsigned bound = 0;
      foreach (jobs[i]) bound += longint'(KeepJobCycles) + longint'(segment_cycles) * longint'(jobs[i].num_bags());
      return bound;
    endfunction

    // each job complete within its own bound of posted, with the cycle it completed at
    task keep_expect_done(string what, mrb_job jobs[$], longint unsigned posted, longint unsigned bounds[$]);
      longint unsigned done_at[$];
      longint unsigned longest = 0;
      int left = jobs.size();
      foreach (jobs[i]) begin
        done_at.push_back(0);
        if (bounds[i] > longest) longest = bounds[i];
      end
      while (left != 0 && cycle - posted < longest) begin
        @(posedge clk);
        foreach (jobs[i])
          if (done_at[i] == 0 && !mix_pending(jobs[i])) begin
            done_at[i] = cycle;
            left--;
          end
      end
      foreach (jobs[i])
        if (done_at[i] == 0 || done_at[i] - posted > bounds[i]) begin
          string progress = $sformatf("%0d of %0d vectors out", jobs[i].next_bag, jobs[i].num_bags());
          if (jobs[i].op == 2) progress = $sformatf("no record of its %0d segments", jobs[i].num_bags());
          if (done_at[i] != 0) progress = $sformatf("done after %0d cycles", done_at[i] - posted);
          tb_error($sformatf("%s: queue %0d %s job tag 0x%0h not complete within %0d cycles of posting, %s", what,
                             jobs[i].queue, mix_kind(jobs[i]), jobs[i].tag, bounds[i], progress));
        end else
          tb_note($sformatf("%s: queue %0d %s job done %0d cycles after posting, bound %0d", what, jobs[i].queue,
                            mix_kind(jobs[i]), done_at[i] - posted, bounds[i]));
    endtask

    // segments of a job whose rows show their planned update, rows in skip excluded
    function int keep_rows_done(mrb_job j, longint skip[$]);
      int done = 0;
      foreach (j.plan.status[s]) begin
        bit [7:0] bytes[];
        if (j.plan.status[s] != SegUpdate || j.seg_rows[s] inside {skip}) continue;
        model.read_bytes(j.plan.row_addr[s], j.plan.new_row[s].size(), bytes);
        if (bytes == j.plan.new_row[s]) done++;
      end
      return done;
    endfunction

    // wait until the segments of rows clear of the locks stop completing
    task keep_wait_settled(mrb_job jobs[$], longint locked[$], int wanted);
      localparam int Poll = 200;
      localparam int Quiet = 3000;
      localparam longint unsigned Limit = 40_000;
      longint unsigned start = cycle;
      longint unsigned changed = cycle;
      int last = -1;
      int done = 0;
      while (cycle - start < Limit) begin
        repeat (Poll) @(posedge clk);
        done = 0;
        foreach (jobs[i]) done += keep_rows_done(jobs[i], locked);
        if (done != last) begin
          last = done;
          changed = cycle;
        end
        if (done == wanted || cycle - changed >= Quiet) break;
      end
      tb_note($sformatf("%0d of %0d segments clear of the locks updated %0d cycles after posting", done, wanted,
                        cycle - start));
    endtask

    // locked_count segments on the locked row at random places, and segment s of the others on row first + s
    function void keep_rows(int segments, int locked_count, longint locked, longint first, ref longint rows[$]);
      bit on_locked[$];
      rows.delete();
      repeat (locked_count) on_locked.push_back(1);
      repeat (segments - locked_count) on_locked.insert(urand_range(0, on_locked.size()), 0);
      foreach (on_locked[s]) rows.push_back(on_locked[s] ? locked : first + s);
    endfunction

    // Software locks rows 23 and 24 of an FP32 table of dimension 16. Queues 2 and 5 each run an SGD job of 160
    // segments, 100 to 150 of them on one locked row. A gradient job and two lookups on other queues complete
    // under both locks.
    task test_lock_grad_queues();
      localparam longint LockedA = 23;
      localparam longint LockedB = 24;
      localparam longint DonorA = 4999;
      localparam longint DonorB = 4998;
      localparam int HotSegments = 160;
      localparam int OtherSegments = 60;
      localparam longint RowsA = 1000;
      localparam longint RowsB = 1500;
      localparam longint OtherRows = 2000;
      mrb_tbl_desc d;
      mrb_patch patch_a;
      mrb_patch patch_b;
      mrb_job hot_a;
      mrb_job hot_b;
      mrb_job second;
      mrb_job lookups[$];
      longint avoid[$];
      longint rows[$];
      int count_a = urand_range(100, 150);
      int count_b = urand_range(100, 150);
      int rows_before;
      longint unsigned posted;
      start_block();
      short_memory();
      make_table(0, TbFmtFp32, 16, 5000, 0, d);
      hot_snapshot(d);
      tb_note($sformatf("%0d segments of queue 2 on row 23, %0d of queue 5 on row 24", count_a, count_b));
      u_host.queue_setup(0, 4, 1, 1, 0);
      u_host.queue_setup(1, 4, 0, 1, 0);
      u_host.queue_setup(2, 4, 0, 2, 0);
      u_host.queue_setup(3, 4, 2, 1, 0);
      u_host.queue_setup(5, 4, 0, 2, 0);
      avoid = {LockedA, LockedB, DonorA, DonorB};
      for (longint r = 0; r < HotSegments; r++) begin
        avoid.push_back(RowsA + r);
        avoid.push_back(RowsB + r);
      end
      for (longint r = 0; r < OtherSegments; r++) avoid.push_back(OtherRows + r);

      // both locks with new contents
      mix_lock_row(0, d, LockedA, DonorA, patch_a);
      store.add_write_watch(d.row_addr(LockedA), d.stride, "row 23 locked by software");
      mix_lock_row(0, d, LockedB, DonorB, patch_b);
      store.add_write_watch(d.row_addr(LockedB), d.stride, "row 24 locked by software");

      rows_before = sb.rows_checked;
      keep_rows(HotSegments, count_a, LockedA, RowsA, rows);
      hot_a = grad_plan_job(2, 0, rows, 0, 3);
      keep_rows(HotSegments, count_b, LockedB, RowsB, rows);
      hot_b = grad_plan_job(5, 0, rows, 0, 3);
      hot_post_grad(hot_a, "segments on row 23");
      hot_post_grad(hot_b, "segments on row 24");
      keep_wait_settled({hot_a, hot_b}, {LockedA, LockedB}, 2 * HotSegments - count_a - count_b);

      rows.delete();
      for (int s = 0; s < OtherSegments; s++) rows.push_back(OtherRows + s);
      second = grad_plan_job(3, 0, rows, urand_range(0, 1), 3);
      lookups.push_back(mix_cold_job(0, 0, d, avoid, {LockedA - 1, LockedB + 1}, 40, 12));
      lookups.push_back(mix_cold_job(1, 0, d, avoid, {LockedA - 1, LockedB + 1}, 30, 12));
      posted = cycle;
      hot_post_grad(second, "rows clear of the locks");
      foreach (lookups[i]) mix_post(lookups[i], "lookup under the locks");
      keep_expect_done("jobs beside both locked rows", {second, lookups[0], lookups[1]}, posted,
                       {keep_bound({second}, KeepSegmentCycles), keep_bound(lookups, KeepSegmentCycles),
                        keep_bound(lookups, KeepSegmentCycles)});
      if (!mix_pending(hot_a)) tb_error("record of the queue 2 gradient job written while row 23 was locked by software");
      if (!mix_pending(hot_b)) tb_error("record of the queue 5 gradient job written while row 24 was locked by software");

      hot_release(0, d, LockedA);
      hot_release(0, d, LockedB);
      drain(400_000);
      for (int q = 0; q < 6; q++) if (q != 4) expect_no_error(q);
      if (sb.rows_checked - rows_before != 2 * HotSegments - count_a - count_b + 2 + OtherSegments)
        tb_error($sformatf("%0d gradient rows checked, %0d expected", sb.rows_checked - rows_before,
                           2 * HotSegments - count_a - count_b + 2 + OtherSegments));
      hot_check_table("table 0", d);
      hot_check_state({hot_a, hot_b, second});
      check_completion_counts();
      check_cpl_producers();
    endtask

    // Software locks row 7 of an FP32 table of dimension 512, which 30 of 40 segments on queue 2 need. Queue 3
    // updates 30 other rows of dimension 512 under the lock.
    task test_lock_grad_wide();
      localparam longint Locked = 7;
      localparam int HotSegments = 40;
      localparam int LockedCount = 30;
      localparam int OtherSegments = 30;
      localparam longint HotRows = 200;
      mrb_tbl_desc d;
      mrb_tbl_desc other_desc;
      mrb_patch patch;
      mrb_job hot;
      mrb_job second;
      longint rows[$];
      int other_table = chance(50) ? 1 : 0;
      longint other_rows = other_table == 1 ? 100 : 600;
      int rows_before;
      longint unsigned posted;
      start_block();
      short_memory();
      make_table(0, TbFmtFp32, 512, 1200, 0, d);
      hot_snapshot(d);
      other_desc = d;
      if (other_table == 1) begin
        make_table(1, TbFmtFp32, 512, 400, 0, other_desc);
        hot_snapshot(other_desc);
      end
      tb_note($sformatf("second job on table %0d", other_table));
      u_host.queue_setup(2, 4, 0, 2, 0);
      u_host.queue_setup(3, 4, 2, 1, 0);

      mix_lock_row(0, d, Locked, longint'(d.rows) - 1, patch);
      store.add_write_watch(d.row_addr(Locked), d.stride, "row 7 locked by software");

      rows_before = sb.rows_checked;
      keep_rows(HotSegments, LockedCount, Locked, HotRows, rows);
      hot = grad_plan_job(2, 0, rows, urand_range(0, 1), 3);
      hot_post_grad(hot, "segments on row 7");
      keep_wait_settled({hot}, {Locked}, HotSegments - LockedCount);

      rows.delete();
      for (int s = 0; s < OtherSegments; s++) rows.push_back(other_rows + s);
      second = grad_plan_job(3, other_table, rows, urand_range(0, 1), 3);
      posted = cycle;
      hot_post_grad(second, "rows clear of the lock");
      keep_expect_done("wide gradient job beside the locked row", {second}, posted,
                       {keep_bound({second}, KeepWideSegmentCycles)});
      if (!mix_pending(hot)) tb_error("record of the queue 2 gradient job written while row 7 was locked by software");

      hot_release(0, d, Locked);
      drain(400_000);
      for (int q = 2; q <= 3; q++) expect_no_error(q);
      if (sb.rows_checked - rows_before != HotSegments - LockedCount + 1 + OtherSegments)
        tb_error($sformatf("%0d gradient rows checked, %0d expected", sb.rows_checked - rows_before,
                           HotSegments - LockedCount + 1 + OtherSegments));
      hot_check_table("table 0", d);
      if (other_table == 1) hot_check_table("table 1", other_desc);
      hot_check_state({hot, second});
      check_completion_counts();
      check_cpl_producers();
    endtask

    // peak of row reads less row writes issued on a table, a lower bound on its rows in the optimizer
    int keep_rows_peak;

    task keep_watch_table(mrb_tbl_desc d);
      longint unsigned hi = d.base + d.rows * longint'(d.stride);
      int open_rows = 0;
      keep_rows_peak = 0;
      while (!keep_stop) begin
        @(negedge clk);
        for (int p = 0; p < NumPorts; p++) begin
          if (mem_req[p].ar_valid && mem_rsp[p].ar_ready && longint'(mem_req[p].ar.addr) >= d.base &&
              longint'(mem_req[p].ar.addr) < hi)
            open_rows++;
          if (mem_req[p].aw_valid && mem_rsp[p].aw_ready && longint'(mem_req[p].aw.addr) >= d.base &&
              longint'(mem_req[p].aw.addr) < hi)
            open_rows--;
        end
        if (open_rows > keep_rows_peak) keep_rows_peak = open_rows;
      end
    endtask

    // narrow SGD jobs on one queue, another posted whenever fewer than two wait, until keep_stop
    task keep_feed_narrow(int queue_id, longint first, int segments);
      while (!keep_stop) begin
        if (sb.pending[queue_id].size() < 2) begin
          longint rows[$];
          mrb_job j;
          pick_rows(segments, 4000, rows);
          foreach (rows[s]) rows[s] += first;
          j = grad_plan_job(queue_id, 0, rows, 0, 2);
          hot_post_grad(j, "narrow segments");
          keep_jobs.push_back(j);
        end
        repeat (100) @(posedge clk);
      end
    endtask

    // Queues 0 and 1 keep the optimizer busy with SGD segments of dimension 16 while queue 2 runs 20 segments
    // of dimension 512, with no lock. Reads of about 1,000 cycles keep each narrow row in the optimizer for
    // over a thousand cycles.
    task test_grad_wide_narrow();
      localparam int NarrowSegments = 600;
      localparam int WideSegments = 20;
      localparam int Lag = 15_000;
      mrb_tbl_desc narrow;
      mrb_tbl_desc wide;
      mrb_job wide_job;
      mrb_job all[$];
      longint rows[$];
      int rows_before;
      longint unsigned posted;
      start_block();
      for (int p = 0; p < NumPorts; p++) mem[p].latency = KeepSlowLatency;
      make_table(0, TbFmtFp32, 16, 8000, 0, narrow);
      make_table(1, TbFmtFp32, 512, 200, 0, wide);
      hot_snapshot(narrow);
      hot_snapshot(wide);
      for (int q = 0; q < 3; q++) u_host.queue_setup(q, 4, 0, 1, 0);
      rows_before = sb.rows_checked;
      keep_stop = 0;
      keep_jobs.delete();

      // queue 0 on rows below 4,000 and queue 1 above, so their order does not matter
      fork
        keep_feed_narrow(0, 0, NarrowSegments);
        keep_feed_narrow(1, 4000, NarrowSegments);
        keep_watch_table(narrow);
      join_none
      repeat (Lag) @(posedge clk);

      pick_rows(WideSegments, wide.rows, rows);
      wide_job = grad_plan_job(2, 1, rows, urand_range(0, 1), 3);
      posted = cycle;
      hot_post_grad(wide_job, "wide segments beside full narrow queues");
      keep_expect_done("wide gradient job beside narrow queues", {wide_job}, posted,
                       {longint'(KeepSlowCycles) * longint'(1 + WideSegments)});
      tb_note($sformatf("up to %0d narrow rows read and not yet written", keep_rows_peak));
      for (int q = 0; q < 2; q++)
        if (sb.pending[q].size() == 0) tb_error($sformatf("queue %0d ran out of narrow jobs before the wide job ended", q));
      keep_stop = 1;
      repeat (200) @(posedge clk);

      drain(2_000_000);
      for (int q = 0; q < 3; q++) expect_no_error(q);
      tb_note($sformatf("%0d narrow jobs posted", keep_jobs.size()));
      if (sb.rows_checked - rows_before < WideSegments)
        tb_error($sformatf("%0d gradient rows checked, at least %0d expected", sb.rows_checked - rows_before, WideSegments));
      hot_check_table("table 0", narrow);
      hot_check_table("table 1", wide);
      all = keep_jobs;
      all.push_back(wide_job);
      hot_check_state(all);
      check_completion_counts();
      check_cpl_producers();
    endtask

    task run_gradkeep_test(input string name, output bit known);
      known = 1;
      case (name)
        "lock_grad_queues": test_lock_grad_queues();
        "lock_grad_wide": test_lock_grad_wide();
        "grad_wide_narrow": test_grad_wide_narrow();
        default: known = 0;
      endcase
    endtask

    // The lookups of other rows need a descriptor, offset, index and row reads per job, at most 432 cycles
    // each with the default memory, and their jobs run one after the other in a queue, so three jobs take
    // about 6,000 cycles at most. The bound leaves a wide margin over that.
    localparam longint unsigned LockEndBound = 20_000;

    // Beside a queue that holds every slot it is allowed, a queue runs one bag at a time. Its rows may issue
    // one at a time as well, each as its bag's head, where parked deterministic bags hold the reorder window
    // of both pipes. These bounds allow 3,000 cycles per job and, per bag, 500 cycles plus one read at the
    // longest latency of the memory for its indices and one for each of its rows.
    localparam longint unsigned LoneJobCycles = 3000;
    localparam longint unsigned LoneBagCycles = 500;

    function longint unsigned lone_bound(mrb_job jobs[$]);
      longint unsigned read = longint'(mem[0].latency + mem[0].jitter);
      longint unsigned rows = 0;
      foreach (jobs[i]) rows += longint'(jobs[i].indices.size());
      return LoneJobCycles * jobs.size() + (LoneBagCycles + read) * mix_bag_count(jobs) + read * rows;
    endfunction

    function mrb_job end_job(int q, mrb_tbl_desc d, longint hot, int bags, int longest, int hot_bag = -1);
      mrb_job j = mix_job(q, 0);
      for (int b = 0; b < bags; b++) begin
        longint rows[$];
        bit [31:0] wts[$];
        repeat (urand_range(b == hot_bag ? 0 : 1, longest)) rows.push_back(mix_free_row(d, {hot}));
        if (b == hot_bag) rows.insert(urand_range(0, rows.size()), hot);
        foreach (rows[i]) wts.push_back(random_weight());
        j.add_bag(rows, wts);
      end
      return j;
    endfunction

    // every listed job complete within the bound, while the lock is held
    task end_expect_done(input string what, input mrb_job jobs[$], input longint unsigned posted,
                         input longint unsigned bound = LockEndBound);
      int in_flight;
      logic [31:0] held;
      bit busy = 1;
      while (busy && cycle - posted < bound) begin
        busy = 0;
        foreach (jobs[i]) if (mix_pending(jobs[i])) busy = 1;
        if (busy) @(posedge clk);
      end
      bags_in_flight(in_flight);
      u_host.read_counter(8, held);
      foreach (jobs[i])
        if (mix_pending(jobs[i]))
          tb_error($sformatf("%s: queue %0d job tag 0x%0h not complete %0d cycles after posting while a row is locked, %0d of %0d vectors out (%0d dispatched bags without a vector, %0d held requests)",
                             what, jobs[i].queue, jobs[i].tag, bound, jobs[i].next_bag, jobs[i].num_bags(),
                             in_flight, held));
      if (!busy) begin
        tb_note($sformatf("%s: done %0d cycles after posting (bound %0d), %0d dispatched bags without a vector", what,
                          cycle - posted, bound, in_flight));
        return;
      end

      // whether the jobs are late or stopped, for the failure report
      while (busy && cycle - posted < bound + 150_000) begin
        busy = 0;
        foreach (jobs[i]) if (mix_pending(jobs[i])) busy = 1;
        if (busy) @(posedge clk);
      end
      tb_note($sformatf("%s: %s %0d cycles after posting, still under the lock", what, busy ? "not done" : "done",
                        cycle - posted));
    endtask

    task end_finish(mrb_tbl_desc d, longint hot);
      mix_release_row(0, d, hot);
      drain(400_000);
      check_completion_counts();
`ifdef MRB_TB_TRAIN
      check_cpl_producers();
`endif
    endtask

    // Queue 2 holds a job of six bags, one of them on the locked row, with a second job of other rows
    // behind it. Queues 0 and 1 then post lookups of other rows, which must complete under the lock.
    task test_lock_job_end();
      localparam longint Hot = 17;
      localparam longint Donor = 4999;
      localparam int Lag = 3000;
      mrb_tbl_desc d;
      mrb_patch patch;
      mrb_job first;
      mrb_job second;
      mrb_job others[$];
      longint unsigned posted;
      int hot_bag = urand_range(0, 5);
      bit quick_memory = chance(50);
      start_block();
      if (quick_memory) short_memory();
      make_table(0, TbFmtFp32, 16, 5000, 0, d);
      for (int q = 0; q < 3; q++) u_host.queue_setup(q, 4, 0, 1, 0);
      tb_note($sformatf("memory latency %s, bag %0d of the first job holds row 17", quick_memory ? "1 to 6" : "default",
                        hot_bag));
      mix_lock_row(0, d, Hot, Donor, patch);

      first = end_job(2, d, Hot, 6, urand_range(1, 8), hot_bag);
      second = end_job(2, d, Hot, urand_range(2, 5), urand_range(1, 8));
      mix_post(first, "bag of the locked row");
      mix_post(second, "behind it");
      repeat (Lag) @(posedge clk);

      for (int q = 0; q < 2; q++)
        repeat (urand_range(2, 3)) others.push_back(mix_cold_job(q, 0, d, {Hot}, {Hot - 1, Hot + 1}, urand_range(4, 10), 8));
      posted = cycle;
      foreach (others[i]) mix_post(others[i], "lookup under the lock");
      end_expect_done("queues 0 and 1", others, posted);
      if (!mix_pending(first)) tb_error("queue 2 job complete while its bag of row 17 is locked");
      if (!mix_pending(second)) tb_error("queue 2 job complete ahead of the job before it");
      mix_expect_held({first}, Hot);
      tb_note($sformatf("queue 2: %0d of %0d vectors out under the lock", first.next_bag, first.num_bags()));

      end_finish(d, Hot);
    endtask

    // Queue 0 parks more bags than a pipe has slots, each holding the locked row, in deterministic order.
    // Queue 1 runs lookups of other rows meanwhile, in deterministic order at odd seeds and in arrival order
    // at even ones.
    task test_lock_order_window();
      localparam longint Hot = 17;
      localparam longint Donor = 4999;
      localparam int HotBags = 150;
      localparam int Lag = 3000;
      mrb_tbl_desc d;
      mrb_patch patch;
      mrb_job hot;
      mrb_job cold[$];
      longint unsigned posted;
      int cold_order = seed % 2 == 1 ? TbOrderDeterministic : TbOrderArrival;
      bit quick_memory = chance(50);
      start_block();
      if (quick_memory) short_memory();
      make_table(0, TbFmtFp32, 16, 5000, 0, d);
      u_host.queue_setup(0, 4, 0, 1, 0);
      u_host.queue_setup(1, 4, 0, 1, 0);
      tb_note($sformatf("memory latency %s, queue 1 order %0d", quick_memory ? "1 to 6" : "default", cold_order));
      mix_lock_row(0, d, Hot, Donor, patch);

      // the other rows of each bag can hold window space while row 17 waits
      hot = mix_job(0, 0, TbOrderDeterministic);
      for (int b = 0; b < HotBags; b++) begin
        longint rows[$];
        bit [31:0] wts[$];
        repeat (urand_range(0, 6)) rows.push_back(mix_free_row(d, {Hot}));
        rows.insert(urand_range(0, rows.size() < 4 ? rows.size() : 4), Hot);
        foreach (rows[i]) wts.push_back(random_weight());
        hot.add_bag(rows, wts);
      end
      mix_post(hot, "bags of the locked row");
      repeat (Lag) @(posedge clk);
      mix_expect_holds();

      repeat (urand_range(2, 3)) begin
        cold.push_back(mix_cold_job(1, 0, d, {Hot}, {Hot - 1, Hot + 1}, urand_range(8, 16), 12));
        cold[$].order = cold_order;
      end
      posted = cycle;
      foreach (cold[i]) mix_post(cold[i], "lookup under the lock");
      end_expect_done("queue 1", cold, posted, lone_bound(cold));
      mix_expect_held({hot}, Hot);

      end_finish(d, Hot);
    endtask

`ifdef MRB_TB_TRAIN
    // Queue 1's lookups are kept out of the scoreboard. A lookup of the updated row may read it between any
    // two of the updates, so each of its bags is checked here against every state the row takes.
    task hot_lookup_post(mrb_job j);
      tb_note($sformatf("queue %0d job tag 0x%0h, lookup of the updated row: %0d bags, pool %0d, order %0d, output %0d",
                        j.queue, j.tag, j.num_bags(), j.pool, j.order, j.out_fmt));
      u_host.job_place(j);
      j.min_version = model.acked[j.table_id];
      j.doorbell_cycle = cycle;
      u_host.producer[j.queue]++;
      u_host.reg_write(u_host.queue_reg(j.queue, u_host.QDoorbell), 32'(u_host.producer[j.queue]));
    endtask

    function string hot_bag_check(mrb_job j, int b, mrb_tbl_desc d, longint hot, bit [7:0] states[$][],
                                  ref bit seen[int]);
      longint unsigned stride = j.out_stride(d.dim);
      int bytes = d.dim * out_bytes(j.out_fmt);
      bit need_acc = j.order == TbOrderDeterministic || j.pool == TbPoolMax;
      bit has_hot = 0;
      string first_diff = "";
      mrb_packet p = new();
      p.tid = j.queue;
      p.user = 24'(b) << 2;
      for (int k = 0; k * 64 < bytes; k++) begin
        int tail = bytes - 64 * k;
        p.data.push_back(store.read_line(j.out_addr + longint'(b) * stride + 64 * k));
        p.keep.push_back(tail >= 64 ? '1 : (64'd1 << tail) - 1);
      end
      for (longint unsigned k = j.offsets[b]; k < j.offsets[b+1]; k++) if (j.indices[k] == hot) has_hot = 1;
      if (!has_hot) return model.compare(j, model.eval_bag(j, b, d, 0, need_acc), p, d.dim);
      foreach (states[s]) begin
        mrb_patch state = new();
        string diff;
        state.addr = d.row_addr(hot);
        state.old_data = states[s];
        state.new_data = states[s];
        model.patches.push_front(state);
        diff = model.compare(j, model.eval_bag(j, b, d, 0, need_acc), p, d.dim);
        void'(model.patches.pop_front());
        if (diff == "") begin
          seen[s] = 1;
          return "";
        end
        if (first_diff == "") first_diff = diff;
      end
      return $sformatf("matches none of the %0d states of row %0d (against the first: %s)", states.size(), hot,
                       first_diff);
    endfunction

    // the record at its ring entry, then every vector against the allowed states
    task hot_lookup_check(input mrb_job j, input mrb_tbl_desc d, input longint hot, input bit [7:0] states[$][],
                          input int number, input longint unsigned limit, ref bit seen[int]);
      localparam logic [31:0] NoBadBag = 32'hffff_ffff;
      longint unsigned start = cycle;
      logic [31:0] produced;
      bit [511:0] record;
      bit [31:0] field[16];
      int q = j.queue;
      do begin
        repeat (20) @(posedge clk);
        u_host.reg_read(u_host.queue_reg(q, u_host.QCplProducer), produced);
      end while (16'(produced[15:0] - 16'(number + 1)) >= 16'h8000 && cycle - start < limit);
      if (16'(produced[15:0] - 16'(number + 1)) >= 16'h8000) begin
        tb_error($sformatf("queue %0d job tag 0x%0h: no record %0d cycles after its turn", q, j.tag, limit));
        return;
      end
      record = store.read_line(u_host.cpl_base[q] + 64 * longint'(j.ring_index % (1 << u_host.ring_log2[q])));
      for (int i = 0; i < 16; i++) field[i] = record[32*i+:32];
      if (field[0] != j.tag || field[1] != (32'h0001_0000 | (32'(q) << 12)) || field[2] != 32'(j.ring_index) ||
          field[3] != NoBadBag || field[4] != 32'(j.num_bags()) || longint'(field[5]) != model.acked[j.table_id])
        tb_error($sformatf("queue %0d job tag 0x%0h: record words 0x%0h 0x%0h %0d 0x%0h %0d %0d, expected tag, error 0, ring index %0d, no bad bag, %0d bags, version %0d",
                           q, j.tag, field[0], field[1], field[2], field[3], field[4], field[5], j.ring_index,
                           j.num_bags(), model.acked[j.table_id]));
      for (int i = 6; i < 16; i++)
        if (field[i] != 0) tb_error($sformatf("queue %0d job tag 0x%0h: record word %0d not zero", q, j.tag, i));
      for (int b = 0; b < j.num_bags(); b++) begin
        string diff = hot_bag_check(j, b, d, hot, states, seen);
        if (diff != "") tb_error($sformatf("queue %0d job tag 0x%0h bag %0d: %s", q, j.tag, b, diff));
      end
      u_host.reg_write(u_host.queue_reg(q, u_host.QCplConsumer), 32'(number + 1));
    endtask

    // about half the bags hold the updated row once among other rows
    function mrb_job hot_lookup_job(mrb_tbl_desc d, longint hot, int bags);
      mrb_job j = mix_job(1, 0);
      for (int b = 0; b < bags; b++) begin
        longint rows[$];
        bit [31:0] wts[$];
        repeat (urand_range(0, 6)) rows.push_back(mix_free_row(d, {hot}));
        if (chance(50)) rows.insert(urand_range(0, rows.size()), hot);
        foreach (rows[i]) wts.push_back(random_weight());
        j.add_bag(rows, wts);
      end
      return j;
    endfunction

    // An SGD job of 200 segments on row 5 keeps it locked by the optimizer most of the time. Queue 0 looks up
    // other rows and queue 1 looks up row 5 among others meanwhile, at the default memory latency.
    task test_lock_opt_hot();
      localparam longint Hot = 5;
      localparam int Segments = 200;
      localparam longint unsigned HotLimit = 400_000;
      localparam int HotJobs = 10;
      mrb_tbl_desc d;
      mrb_job grad;
      mrb_job cold[$];
      mrb_job hot[$];
      mrb_job last;
      longint rows[$];
      bit [7:0] states[$][];
      bit [7:0] final_state[$][];
      bit seen[int];
      bit seen_final[int];
      longint unsigned posted;
      int rows_before;
      start_block();
      make_table(0, TbFmtFp32, 32, 5000, 0, d);
      u_host.queue_setup(0, 4, 0, 1, 0);
      u_host.queue_setup(1, 4, 0, 1, 0);
      u_host.queue_setup(3, 4, 0, 1, 0);
      sb.cpl_set[1] = 0;

      repeat (Segments) rows.push_back(Hot);
      grad = grad_plan_job(3, 0, rows, 0, 2);
      rows_before = sb.rows_checked;
      u_host.grad_job(grad);
      tb_note($sformatf("queue 3 gradient job tag 0x%0h, SGD, %0d segments on row %0d", grad.tag, Segments, Hot));
      states.push_back(grad.plan.old_row[0]);
      foreach (grad.plan.new_row[s]) states.push_back(grad.plan.new_row[s]);
      final_state.push_back(states[$]);

      for (int k = 0; k < 3; k++) begin
        hot.push_back(hot_lookup_job(d, Hot, urand_range(6, 12)));
        hot_lookup_post(hot[$]);
        cold.push_back(mix_cold_job(0, 0, d, {Hot}, {Hot - 1, Hot + 1}, urand_range(6, 12), 8));
        if (k == 0) posted = cycle;
        mix_post(cold[$], "lookup of other rows");
      end
      end_expect_done("queue 0 beside the updates of row 5", cold, posted);
      if (!mix_pending(grad))
        tb_error("gradient job complete before queue 0's lookups, so they did not run beside its updates");
      foreach (hot[i]) hot_lookup_check(hot[i], d, Hot, states, i, HotLimit, seen);

      // more lookups spread over the rest of the updates
      while (mix_pending(grad) && hot.size() < HotJobs) begin
        repeat (urand_range(2000, 20000)) @(posedge clk);
        if (!mix_pending(grad)) break;
        hot.push_back(hot_lookup_job(d, Hot, urand_range(6, 12)));
        hot_lookup_post(hot[$]);
        hot_lookup_check(hot[$], d, Hot, states, hot.size() - 1, HotLimit, seen);
      end
      tb_note($sformatf("%0d jobs of queue 1 matched %0d of the %0d states of row %0d", hot.size(), seen.size(),
                        states.size(), Hot));
      drain(HotLimit);

      // rung after the record, so only the last state is allowed
      last = hot_lookup_job(d, Hot, 8);
      hot_lookup_post(last);
      hot_lookup_check(last, d, Hot, final_state, hot.size(), HotLimit, seen_final);
      if (seen_final.size() == 0) tb_note("no bag of the last lookup held row 5");

      drain(HotLimit);
      expect_no_error(0);
      expect_no_error(1);
      expect_no_error(3);
      if (sb.rows_checked - rows_before != 1)
        tb_error($sformatf("%0d gradient rows checked, row %0d expected", sb.rows_checked - rows_before, Hot));
      check_completion_counts();
      check_cpl_producers();
      u_host.expect_reg(u_host.queue_reg(1, u_host.QCplCount), 32'(hot.size() + 1), 32'hffff);
    endtask
`endif

    task run_lockend_test(input string name, output bit known);
      known = 1;
      case (name)
        "lock_job_end": test_lock_job_end();
        "lock_order_window": test_lock_order_window();
`ifdef MRB_TB_TRAIN
        "lock_opt_hot": test_lock_opt_hot();
`endif
        default: known = 0;
      endcase
    endtask

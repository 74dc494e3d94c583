    localparam longint unsigned MixAckLimit = 20_000;

    // A lookup queue beside parked bags may hold only the slot kept for it, so its bags can run one at a time.
    // Each bag needs its index and row reads at 1 to 6 cycles and the pipes behind them, which take a few
    // hundred cycles. The bounds allow 500 cycles per bag and 3,000 per job for the descriptor and offsets.
    localparam int MixBagCycles = 500;
    localparam int MixJobCycles = 3000;

    // software lock of one row, with the contents of another row written while it is held
    task mix_lock_row(input int t, input mrb_tbl_desc d, input longint row, input longint donor, output mrb_patch patch);
      bit slverr;
      bit seen;
      int cycles;
      int bytes = row_size(d.fmt, d.dim);
      patch = new();
      patch.addr = d.row_addr(row);
      model.read_bytes(patch.addr, bytes, patch.old_data);
      model.read_bytes(d.row_addr(donor), bytes, patch.new_data);
      patch.lock_cycle = cycle;
      model.patches.push_back(patch);

      u_host.lock_command(t, row, 1, slverr, cycles);
      if (slverr) tb_error($sformatf("lock of table %0d row %0d refused", t, row));
      u_host.wait_lock_status(0, MixAckLimit, seen);
      if (!seen) tb_fatal($sformatf("no lock acknowledge for table %0d row %0d", t, row));
      void'(store.add_watch(patch.addr, 64 * row_beat_count(d.fmt, d.dim),
                            $sformatf("row %0d of table %0d locked by software", row, t)));
      foreach (patch.new_data[i]) store.write_byte(patch.addr + i, patch.new_data[i]);

      // a job rung from here on cannot read the row before the release, so it must see the new row
      patch.release_cycle = cycle;
      patch.released = 1;
    endtask

    task mix_release_row(input int t, input mrb_tbl_desc d, input longint row);
      bit slverr;
      bit seen;
      int cycles;
      unwatch(d.row_addr(row));
      u_host.lock_command(t, row, 2, slverr, cycles);
      if (slverr) tb_error($sformatf("release of table %0d row %0d refused", t, row));
      u_host.wait_lock_status(1, MixAckLimit, seen);
      if (!seen) tb_fatal($sformatf("no release acknowledge for table %0d row %0d", t, row));
    endtask

    function longint mix_free_row(mrb_tbl_desc d, longint avoid[$]);
      longint row;
      do row = longint'(urand_range(100, int'(d.rows) - 1)); while (row inside {avoid});
      return row;
    endfunction

    function mrb_job mix_job(int q, int t, int order = -1);
      mrb_job j = new();
      j.queue = q;
      j.table_id = t;
      j.pool = urand_range(0, 3);
      j.order = order >= 0 ? order : urand_range(0, 1);
      j.out_fmt = urand_range(0, 2);
      j.oor = TbOorZero;
      j.idx64 = $urandom % 2;
      j.off64 = $urandom % 2;
      j.tag = $urandom;
      return j;
    endfunction

    // Most bags hold the locked row near their start, ahead of up to longest other rows. A read across the
    // patch may return either row, so only a job rung under the lock holds the row twice in a bag.
    function mrb_job mix_hot_job(int q, int t, mrb_tbl_desc d, longint hot, int bags, int longest, bit locked,
                                 int order = -1);
      mrb_job j = mix_job(q, t, order);
      for (int b = 0; b < bags; b++) begin
        longint rows[$];
        bit [31:0] wts[$];
        repeat (urand_range(0, longest)) rows.push_back(mix_free_row(d, {hot}));
        if (chance(85)) rows.insert(urand_range(0, rows.size() < 2 ? rows.size() : 2), hot);
        if (locked && chance(15)) rows.insert(urand_range(0, rows.size()), hot);
        foreach (rows[i]) wts.push_back(random_weight());
        j.add_bag(rows, wts);
      end
      return j;
    endfunction

    // bags of other rows, a fifth of them next to the locked rows
    function mrb_job mix_cold_job(int q, int t, mrb_tbl_desc d, longint avoid[$], longint nearby[$], int bags,
                                  int longest);
      mrb_job j = mix_job(q, t);
      for (int b = 0; b < bags; b++) begin
        longint rows[$];
        bit [31:0] wts[$];
        repeat (urand_range(1, longest))
          rows.push_back(nearby.size() != 0 && chance(20) ? nearby[urand_range(0, nearby.size() - 1)] : mix_free_row(d, avoid));
        foreach (rows[i]) wts.push_back(random_weight());
        j.add_bag(rows, wts);
      end
      return j;
    endfunction

    task mix_post(mrb_job j, string role);
      tb_note($sformatf("queue %0d job tag 0x%0h, %s: table %0d, %0d bags, pool %0d, order %0d, output %0d", j.queue, j.tag,
                        role, j.table_id, j.num_bags(), j.pool, j.order, j.out_fmt));
      u_host.job(j);
    endtask

    function int mix_first_bag_of(mrb_job j, longint row);
      for (int b = 0; b < j.num_bags(); b++)
        for (longint unsigned k = j.offsets[b]; k < j.offsets[b+1]; k++) if (j.indices[k] == row) return b;
      return j.num_bags();
    endfunction

    function bit mix_pending(mrb_job j);
      foreach (sb.pending[j.queue][i]) if (sb.pending[j.queue][i] == j) return 1;
      return 0;
    endfunction

    function string mix_kind(mrb_job j);
      return j.op == 2 ? "gradient" : "lookup";
    endfunction

    function int mix_bag_count(mrb_job jobs[$]);
      int n = 0;
      foreach (jobs[i]) n += jobs[i].num_bags();
      return n;
    endfunction

    // the queues of jobs that need no locked row complete while the locks are held
    task mix_expect_done(input string what, input mrb_job jobs[$], input longint unsigned posted);
      longint unsigned bound = longint'(MixJobCycles * jobs.size() + MixBagCycles * mix_bag_count(jobs));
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
          tb_error($sformatf("%s: queue %0d job tag 0x%0h not complete %0d cycles after posting with rows locked, %0d of %0d vectors out (%0d dispatched bags without a vector, %0d held requests)",
                             what, jobs[i].queue, jobs[i].tag, bound, jobs[i].next_bag, jobs[i].num_bags(), in_flight,
                             held));
      if (!busy) tb_note($sformatf("%s: done %0d cycles after posting, %0d dispatched bags without a vector, %0d held requests", what,
                                   cycle - posted, in_flight, held));
    endtask

    // no vector of a bag that needs a locked row leaves before the release, when the job was rung under the lock
    function void mix_expect_held(mrb_job jobs[$], longint row);
      foreach (jobs[i]) begin
        int first = mix_first_bag_of(jobs[i], row);
        if (jobs[i].next_bag > first)
          tb_error($sformatf("queue %0d output %0d vectors with the lock held, bag %0d needs locked row %0d", jobs[i].queue,
                             jobs[i].next_bag, first, row));
      end
    endfunction

    // the slot rule gives the parked bags every slot not kept for a queue without bags, once only the hot
    // queues have work
    task mix_expect_parked(int hot_queues[$]);
      int others = 0;
      for (int q = 0; q < 16; q++) if (!(q inside {hot_queues}) && sb.pending[q].size() != 0) others++;
      if (others == 0) expect_parked(hot_queues.size());
      else tb_note($sformatf("parked bags not counted, %0d other queues still have jobs", others));
    endtask

    task mix_expect_holds();
      logic [31:0] held;
      u_host.read_counter(8, held);
      if (held == 0) tb_error("no request counted as held by a row lock while bags of the locked row were dispatched");
    endtask

    // Hot queues at three priority levels, two of them capped, park bags on a locked row. Lookup queues at the
    // lowest and highest levels, and one posted before the lock, must complete meanwhile.
    task test_lock_mix_levels();
      localparam longint Hot = 17;
      localparam longint Donor = 4999;
      localparam int HotBags = 90;
      localparam int Lag = 3000;
      mrb_tbl_desc d;
      mrb_patch patch;
      mrb_job hot[$];
      mrb_job prior[$];
      mrb_job later[$];
      longint unsigned posted;
      int hot_queues[3] = '{0, 2, 3};
      int fmt = chance(50) ? TbFmtInt8 : TbFmtBf16;
      start_block();
      short_memory();
      make_table(0, fmt, fmt == TbFmtInt8 ? 128 : 64, 5000, 0, d);
      tb_note($sformatf("table 0 format %0d dimension %0d stride %0d", d.fmt, d.dim, d.stride));
      u_host.queue_setup(0, 4, 3, 2, 24);
      u_host.queue_setup(1, 4, 0, 1, 0);
      u_host.queue_setup(2, 4, 1, 1, 0);
      u_host.queue_setup(3, 4, 2, 3, 40);
      u_host.queue_setup(4, 4, 3, 5, 8);
      u_host.queue_setup(5, 4, 2, 1, 0);

      prior.push_back(mix_cold_job(5, 0, d, {Hot}, {Hot - 1, Hot + 1}, 60, 16));
      prior.push_back(mix_cold_job(1, 0, d, {Hot}, {Hot - 1, Hot + 1}, 40, 16));
      posted = cycle;
      foreach (prior[i]) mix_post(prior[i], "lookup before the lock");
      repeat (urand_range(50, 400)) @(posedge clk);
      mix_lock_row(0, d, Hot, Donor, patch);

      foreach (hot_queues[i]) begin
        hot.push_back(mix_hot_job(hot_queues[i], 0, d, Hot, HotBags, 12, 1));
        mix_post(hot[$], "bags of the locked row");
      end
      mix_expect_done("lookups posted before the lock", prior, posted);
      repeat (Lag) @(posedge clk);
      mix_expect_parked({0, 2, 3});
      mix_expect_holds();

      for (int k = 0; k < 2; k++) begin
        later.push_back(mix_cold_job(1, 0, d, {Hot}, {Hot - 1, Hot + 1}, 12, 12));
        later.push_back(mix_cold_job(4, 0, d, {Hot}, {Hot - 1, Hot + 1}, 12, 12));
      end
      later.push_back(mix_cold_job(5, 0, d, {Hot}, {Hot - 1, Hot + 1}, 12, 12));
      posted = cycle;
      foreach (later[i]) mix_post(later[i], "lookup under the lock");
      mix_expect_done("lookups posted under the lock", later, posted);
      mix_expect_held(hot, Hot);

      mix_release_row(0, d, Hot);
      drain(400_000);
      check_completion_counts();
`ifdef MRB_TB_TRAIN
      check_cpl_producers();
`endif
    endtask

    // Two tables, each with a locked row, and weighted queues of one level. Hot bags run before and under the
    // locks. Lookup queues read the locked row numbers of the other table and the rows next to the locked ones.
    task test_lock_mix_tables();
      localparam longint HotA = 17;
      localparam longint HotB = 33;
      localparam longint Donor = 4999;
      localparam int Lag = 3000;
      mrb_tbl_desc da;
      mrb_tbl_desc db;
      mrb_patch patch_a;
      mrb_patch patch_b;
      mrb_job early_hot[$];
      mrb_job cold_early[$];
      mrb_job hot_a[$];
      mrb_job hot_b[$];
      mrb_job later[$];
      longint unsigned posted;
      start_block();
      short_memory();
      make_table(0, TbFmtInt8, 64, 5000, 0, da);
      make_table(1, chance(50) ? TbFmtBf16 : TbFmtFp16, 128, 5000, 0, db);
      tb_note($sformatf("table 1 format %0d", db.fmt));
      u_host.queue_setup(0, 4, 0, 8, 0);
      u_host.queue_setup(1, 4, 0, 1, 0);
      u_host.queue_setup(2, 4, 0, 4, 0);
      u_host.queue_setup(3, 4, 0, 2, 0);
      u_host.queue_setup(4, 4, 0, 1, 0);
      u_host.queue_setup(5, 4, 0, 6, 0);

      // bags of both hot rows in flight when the locks are placed
      early_hot.push_back(mix_hot_job(0, 0, da, HotA, 60, 24, 0));
      early_hot.push_back(mix_hot_job(2, 1, db, HotB, 60, 24, 0));
      cold_early.push_back(mix_cold_job(1, 0, da, {HotA}, {HotA - 1, HotA + 1, HotB}, 50, 16));
      posted = cycle;
      foreach (early_hot[i]) mix_post(early_hot[i], "bags of a row locked later");
      mix_post(cold_early[0], "lookup before the locks");
      repeat (urand_range(20, 300)) @(posedge clk);
      if (chance(50)) begin
        mix_lock_row(0, da, HotA, Donor, patch_a);
        mix_lock_row(1, db, HotB, Donor, patch_b);
      end else begin
        mix_lock_row(1, db, HotB, Donor, patch_b);
        mix_lock_row(0, da, HotA, Donor, patch_a);
      end

      hot_b.push_back(mix_hot_job(3, 1, db, HotB, 60, 24, 1, TbOrderDeterministic));
      hot_a.push_back(mix_hot_job(0, 0, da, HotA, 60, 24, 1));
      hot_b.push_back(mix_hot_job(2, 1, db, HotB, 60, 24, 1));
      foreach (hot_b[i]) mix_post(hot_b[i], "bags of a locked row");
      mix_post(hot_a[0], "bags of a locked row");
      mix_expect_done("lookups posted before the locks", cold_early, posted);
      repeat (Lag) @(posedge clk);
      mix_expect_parked({0, 2, 3});
      mix_expect_holds();

      for (int k = 0; k < 2; k++) begin
        later.push_back(mix_cold_job(1, 0, da, {HotA}, {HotA - 1, HotA + 1, HotB}, 12, 16));
        later.push_back(mix_cold_job(4, 1, db, {HotB}, {HotB - 1, HotB + 1, HotA}, 12, 16));
      end
      later.push_back(mix_cold_job(5, 1, db, {HotB}, {HotB - 1, HotB + 1, HotA}, 16, 16));
      posted = cycle;
      foreach (later[i]) mix_post(later[i], "lookup under the lock");
      mix_expect_done("lookups posted under the locks", later, posted);
      mix_expect_held(hot_a, HotA);
      mix_expect_held(hot_b, HotB);

      if (chance(50)) begin
        mix_release_row(0, da, HotA);
        mix_release_row(1, db, HotB);
      end else begin
        mix_release_row(1, db, HotB);
        mix_release_row(0, da, HotA);
      end
      drain(400_000);
      check_completion_counts();
`ifdef MRB_TB_TRAIN
      check_cpl_producers();
`endif
    endtask

    // One queue parks bags that hold the locked row first and 8 to 16 other rows after it, beside one lookup
    // queue of short bags.
    task test_lock_mix_long();
      localparam longint Hot = 17;
      localparam longint Donor = 4999;
      localparam int HotBags = 200;
      localparam int Lag = 3000;
      mrb_tbl_desc d;
      mrb_patch patch;
      mrb_job hot;
      mrb_job cold[$];
      longint unsigned posted;
      start_block();
      short_memory();
      make_table(0, TbFmtFp32, 16, 5000, 0, d);
      u_host.queue_setup(0, 4, 0, 1, 0);
      u_host.queue_setup(1, 4, 0, 1, 0);
      mix_lock_row(0, d, Hot, Donor, patch);

      hot = mix_job(0, 0);
      for (int b = 0; b < HotBags; b++) begin
        longint rows[$] = {Hot};
        repeat (urand_range(8, 16)) rows.push_back(mix_free_row(d, {Hot}));
        hot.add_bag(rows);
      end
      mix_post(hot, "bags of the locked row");
      repeat (Lag) @(posedge clk);
      mix_expect_parked({0});
      mix_expect_holds();

      cold.push_back(cold_job(1));
      posted = cycle;
      mix_post(cold[0], "lookup under the lock");
      mix_expect_done("lookup beside long bags of the locked row", cold, posted);
      mix_expect_held({hot}, Hot);

      mix_release_row(0, d, Hot);
      drain(400_000);
      check_completion_counts();
`ifdef MRB_TB_TRAIN
      check_cpl_producers();
`endif
    endtask

`ifdef MRB_TB_TRAIN
    // A gradient job of 160 segments waits on a host lock of its 13th row while two lookup queues and a second
    // gradient job of other rows run on other queues and levels. Everything but the first gradient job must complete under
    // the lock, and its locked row is updated from the contents written under the lock.
    task test_lock_mix_grad();
      localparam longint Locked = 23;
      localparam longint Donor = 4999;
      localparam int LockedSegment = 12;
      localparam int FirstSegments = 160;
      localparam int SecondSegments = 60;
      localparam longint FirstRows = 1000;
      localparam longint SecondRows = 2000;
      localparam int Lag = 1500;
      // The second gradient job and the lookups each need about ten dependent accesses of at most 6 cycles and
      // a few thousand beats, so 40,000 cycles is far beyond their time with the optimizer traffic added.
      localparam longint unsigned Bound = 40_000;
      mrb_tbl_desc d;
      mrb_patch patch;
      mrb_job first;
      mrb_job second;
      mrb_job prior[$];
      mrb_job others[$];
      longint avoid[$];
      longint rows[$];
      longint unsigned locked_addr;
      longint unsigned posted;
      longint unsigned others_posted;
      int rows_before;
      bit busy = 1;
      start_block();
      short_memory();
      make_table(0, chance(50) ? TbFmtFp32 : TbFmtBf16, 32, 5000, 0, d);
      tb_note($sformatf("table 0 format %0d", d.fmt));
      locked_addr = d.row_addr(Locked);
      u_host.queue_setup(1, 4, 0, 1, 0);
      u_host.queue_setup(2, 4, 0, 2, 0);
      u_host.queue_setup(3, 4, 2, 1, 0);
      u_host.queue_setup(4, 4, 3, 4, 6);
      avoid.push_back(Locked);
      for (longint r = 0; r < 200; r++) begin
        avoid.push_back(FirstRows + r);
        avoid.push_back(SecondRows + r);
      end

      prior.push_back(mix_cold_job(1, 0, d, avoid, {Locked - 1, Locked + 1}, 120, 12));
      posted = cycle;
      mix_post(prior[0], "lookup before the lock");
      repeat (urand_range(100, 300)) @(posedge clk);

      // the lock, then the contents the first job must update
      mix_lock_row(0, d, Locked, Donor, patch);
      store.add_write_watch(locked_addr, d.stride, "row 23 locked by software");

      for (int s = 0; s < FirstSegments; s++) rows.push_back(s == LockedSegment ? Locked : FirstRows + s);
      first = grad_plan_job(2, 0, rows, urand_range(0, 1), 3);
      rows_before = sb.rows_checked;
      u_host.grad_job(first);
      tb_note($sformatf("queue 2 gradient job tag 0x%0h, optimizer %0d, %0d segments, segment %0d on the locked row",
                        first.tag, first.optimizer, FirstSegments, LockedSegment));
      repeat (Lag) @(posedge clk);

      rows.delete();
      for (int s = 0; s < SecondSegments; s++) rows.push_back(SecondRows + s);
      second = grad_plan_job(3, 0, rows, urand_range(0, 1), 3);
      u_host.grad_job(second);
      tb_note($sformatf("queue 3 gradient job tag 0x%0h, optimizer %0d, %0d segments of other rows", second.tag,
                        second.optimizer, SecondSegments));
      others.push_back(second);
      others.push_back(mix_cold_job(4, 0, d, avoid, {Locked - 1, Locked + 1}, 30, 12));
      others.push_back(mix_cold_job(1, 0, d, avoid, {Locked - 1, Locked + 1}, 20, 12));
      for (int i = 1; i < others.size(); i++) mix_post(others[i], "lookup under the lock");
      others_posted = cycle;
      mix_expect_done("lookup posted before the lock", prior, posted);

      posted = others_posted;
      while (busy && cycle - posted < Bound) begin
        busy = 0;
        foreach (others[i]) if (mix_pending(others[i])) busy = 1;
        if (busy) @(posedge clk);
      end
      foreach (others[i])
        if (mix_pending(others[i])) begin
          string progress = $sformatf("%0d of %0d vectors out", others[i].next_bag, others[i].num_bags());
          if (others[i].op == 2) progress = $sformatf("no record of its %0d segments", others[i].num_bags());
          tb_error($sformatf("queue %0d %s job not complete %0d cycles after posting with row 23 locked, %s",
                             others[i].queue, mix_kind(others[i]), Bound, progress));
        end
      if (!busy) tb_note($sformatf("other queues done %0d cycles after posting", cycle - posted));
      if (!mix_pending(first)) tb_error("record of the gradient job written while its row 23 was locked by software");

      // the write watch goes first, since the update of row 23 may follow the release at once
      unwatch(locked_addr);
      foreach (store.write_watches[i])
        if (store.write_watches[i].lo == locked_addr) begin
          store.write_watches.delete(i);
          break;
        end
      mix_release_row(0, d, Locked);
      drain(400_000);
      for (int q = 1; q <= 4; q++) expect_no_error(q);
      if (sb.rows_checked - rows_before != FirstSegments + SecondSegments)
        tb_error($sformatf("%0d gradient rows checked, %0d expected", sb.rows_checked - rows_before,
                           FirstSegments + SecondSegments));
      check_completion_counts();
      check_cpl_producers();
    endtask
`endif

    task run_lockmix_test(input string name, output bit known);
      known = 1;
      case (name)
        "lock_mix_levels": test_lock_mix_levels();
        "lock_mix_tables": test_lock_mix_tables();
        "lock_mix_long": test_lock_mix_long();
`ifdef MRB_TB_TRAIN
        "lock_mix_grad": test_lock_mix_grad();
`endif
        default: known = 0;
      endcase
    endtask

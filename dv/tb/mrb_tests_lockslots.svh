    localparam longint HotRow = 17;
    localparam int Slots = 128;

    // memory of 1 to 6 cycles for reads and writes
    function void short_memory();
      for (int p = 0; p < NumPorts; p++) begin
        mem[p].latency = 1;
        mem[p].jitter = 5;
        mem[p].write_latency = 1;
        mem[p].write_jitter = 5;
      end
    endfunction

    // software lock of the hot row, with new contents written while it is held
    task hold_hot_row(mrb_tbl_desc d);
      localparam longint unsigned AckLimit = 20_000;
      bit slverr;
      bit seen;
      int cycles;
      u_host.lock_command(0, HotRow, 1, slverr, cycles);
      if (slverr) tb_error("lock of the hot row refused");
      u_host.wait_lock_status(0, AckLimit, seen);
      if (!seen) tb_fatal("no lock acknowledge for the hot row");
      void'(store.add_watch(d.row_addr(HotRow), d.stride, "hot row locked by software"));

      // no patch entry for the model, so every bag must see the new row
      for (int i = 0; i < row_size(d.fmt, d.dim); i++)
        store.write_byte(d.row_addr(HotRow) + i, i % 4 == 3 ? 8'h40 : 8'($urandom));
    endtask

    task free_hot_row(mrb_tbl_desc d);
      localparam longint unsigned AckLimit = 20_000;
      bit slverr;
      bit seen;
      int cycles;
      unwatch(d.row_addr(HotRow));
      u_host.lock_command(0, HotRow, 2, slverr, cycles);
      if (slverr) tb_error("release of the hot row refused");
      u_host.wait_lock_status(1, AckLimit, seen);
      if (!seen) tb_fatal("no release acknowledge for the hot row");
    endtask

    // bags of two rows from 100 to 4,099
    function mrb_job cold_job(int q);
      mrb_job j = new();
      j.queue = q;
      j.table_id = 0;
      j.order = urand_range(0, 1);
      j.tag = $urandom;
      for (int b = 0; b < 10; b++) j.add_bag({longint'(urand_range(100, 4099)), longint'(urand_range(100, 4099))});
      return j;
    endfunction

    // bag b of queue 0 is the hot row and row 1000 + b
    function mrb_job paired_job(int bags);
      mrb_job j = new();
      j.queue = 0;
      j.table_id = 0;
      j.order = urand_range(0, 1);
      j.tag = $urandom;
      for (int b = 0; b < bags; b++) j.add_bag({HotRow, longint'(1000 + b)});
      return j;
    endfunction

    // every bag holds the hot row once or twice among up to three other rows
    function mrb_job hot_job(int q, int bags);
      mrb_job j = new();
      j.queue = q;
      j.table_id = 0;
      j.order = urand_range(0, 1);
      j.tag = $urandom;
      for (int b = 0; b < bags; b++) begin
        longint rows[$];
        repeat (urand_range(0, 3)) rows.push_back(longint'(urand_range(100, 4999)));
        rows.insert(urand_range(0, rows.size()), HotRow);
        if (chance(20)) rows.insert(urand_range(0, rows.size()), HotRow);
        j.add_bag(rows);
      end
      return j;
    endfunction

    // Queue 1's jobs need a descriptor, offsets, index and row reads, each a round trip of at most 6 cycles
    // plus the pipeline, so they take a few hundred cycles alone. The bound leaves a wide margin over that.
    task expect_cold_done(mrb_job hot[$], mrb_job cold[$], longint unsigned posted);
      localparam longint unsigned ColdBound = 8000;
      int in_flight;
      logic [31:0] held;
      while (sb.pending[1].size() != 0 && cycle - posted < ColdBound) @(posedge clk);
      bags_in_flight(in_flight);
      u_host.read_counter(8, held);
      if (sb.pending[1].size() != 0)
        tb_error($sformatf("queue 1: %0d of %0d jobs not complete %0d cycles after posting while the hot row is locked (%0d bags in flight, %0d held requests)",
                           sb.pending[1].size(), cold.size(), ColdBound, in_flight, held));
      else
        tb_note($sformatf("queue 1 done %0d cycles after posting, %0d bags in flight, %0d held requests", cycle - posted,
                          in_flight, held));
      while (cycle - posted < ColdBound) @(posedge clk);
      foreach (hot[i])
        if (hot[i].next_bag != 0 || sb.pending[hot[i].queue].size() == 0)
          tb_error($sformatf("queue %0d output %0d vectors of bags holding the locked row", hot[i].queue, hot[i].next_bag));
    endtask

    // Every queue with no bag in flight keeps a slot, so parked bags of the hot queues stop at the slots
    // less the queues of the block without a bag in flight.
    task expect_parked(int hot_queues);
      logic [31:0] config_word;
      int in_flight;
      int expected;
      u_host.reg_read(u_host.RegHwConfig, config_word);
      expected = Slots - (int'(config_word[23:16]) - hot_queues);
      bags_in_flight(in_flight);
      if (in_flight != expected)
        tb_error($sformatf("%0d bags of %0d queues in flight before queue 1 posts, %0d slots less %0d queues without bags gives %0d",
                           in_flight, hot_queues, Slots, int'(config_word[23:16]) - hot_queues, expected));
    endtask

    task test_lock_slots();
      localparam int HotBags = 276;
      localparam int Lag = 3000;
      mrb_tbl_desc d;
      mrb_job hot[$];
      mrb_job cold[$];
      longint unsigned posted;
      start_block();
      short_memory();
      make_table(0, TbFmtFp32, 16, 5000, 0, d);
      u_host.queue_setup(0, 4, 0, 1, 0);
      u_host.queue_setup(1, 4, 0, 1, 0);
      hold_hot_row(d);

      hot.push_back(paired_job(HotBags));
      u_host.job(hot[0]);
      repeat (Lag) @(posedge clk);
      expect_parked(1);

      cold.push_back(cold_job(1));
      u_host.job(cold[0]);
      posted = cycle;
      expect_cold_done(hot, cold, posted);

      free_hot_row(d);
      drain(200_000);
      check_completion_counts();
    endtask

    // Bags of three queues that all hold the hot row take every slot before queue 1 posts. Queue 1's jobs
    // hold other rows only.
    task test_lock_slots_shared();
      localparam int HotBags = 100;
      localparam int Lag = 3000;
      mrb_tbl_desc d;
      mrb_job hot[$];
      mrb_job cold[$];
      longint unsigned posted;
      start_block();
      short_memory();
      make_table(0, TbFmtFp32, 16, 5000, 0, d);
      for (int q = 0; q < 4; q++) u_host.queue_setup(q, 4, 0, 1, 0);
      hold_hot_row(d);

      for (int q = 0; q < 4; q++)
        if (q != 1) begin
          hot.push_back(hot_job(q, HotBags));
          u_host.job(hot[$]);
        end
      repeat (Lag) @(posedge clk);
      expect_parked(3);

      posted = cycle;
      for (int i = 0; i < 2; i++) begin
        cold.push_back(cold_job(1));
        u_host.job(cold[$]);
      end
      expect_cold_done(hot, cold, posted);

      free_hot_row(d);
      drain(200_000);
      check_completion_counts();
    endtask

`ifdef MRB_TB_TRAIN
    // An optimizer update of the hot row holds its lock while the memory holds its row read, and bags of the
    // hot row wait behind it as behind a software lock.
    task test_lock_slots_optim();
      localparam int HotBags = 276;
      localparam int Lag = 3000;
      localparam longint unsigned ReadLimit = 20_000;
      mrb_tbl_desc d;
      mrb_job grad;
      mrb_job hot[$];
      mrb_job cold[$];
      longint unsigned posted;
      int mark;
      start_block();
      short_memory();
      make_table(0, TbFmtFp32, 16, 5000, 0, d);
      for (int q = 0; q < 3; q++) u_host.queue_setup(q, 4, 0, 1, 0);

      // the optimizer reads the row only once it holds the lock
      for (int p = 0; p < NumPorts; p++) mem[p].hold(d.row_addr(HotRow), 64);
      mark_range(d.row_addr(HotRow), 64, mark);
      u_host.grad_as_patch = 1;
      grad = grad_plan_job(2, 0, {HotRow}, 0);
      u_host.grad_job(grad);
      posted = cycle;
      while (!ar_marks[mark].seen && cycle - posted < ReadLimit) @(posedge clk);
      if (!ar_marks[mark].seen) tb_fatal("no optimizer read of the hot row");
      void'(store.add_watch(d.row_addr(HotRow), d.stride, "hot row under an optimizer update"));

      hot.push_back(paired_job(HotBags));
      u_host.job(hot[0]);
      repeat (Lag) @(posedge clk);

      cold.push_back(cold_job(1));
      u_host.job(cold[0]);
      posted = cycle;
      expect_cold_done(hot, cold, posted);
      if (sb.pending[2].size() == 0) tb_error("gradient job complete while the memory holds its row read");

      unwatch(d.row_addr(HotRow));
      for (int p = 0; p < NumPorts; p++) mem[p].end_hold();
      drain(200_000);
      u_host.grad_as_patch = 0;
      check_completion_counts();
    endtask
`endif

    task run_lockslots_test(input string name, output bit known);
      known = 1;
      case (name)
        "lock_slots": test_lock_slots();
        "lock_slots_shared": test_lock_slots_shared();
`ifdef MRB_TB_TRAIN
        "lock_slots_optim": test_lock_slots_optim();
`endif
        default: known = 0;
      endcase
    endtask

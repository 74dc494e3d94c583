    // A gradient job waits behind a host lock on its first row while a lookup job of other rows runs on another
    // queue. The lookup job must complete with the lock still held, and the first row is updated after the release.
    task test_grad_lock(int dim);
      localparam longint unsigned Locked = 17;
      localparam int Segments = 200;
      localparam int FirstRow = 1000;
      localparam int LookupBags = 10;
      localparam longint unsigned AckLimit = 20_000;
      // The lookup reads its descriptor, offsets, indices and rows and writes its vectors and record, a chain of
      // about ten accesses of at most 6 cycles each, and its 10 bags of up to 8 rows take a few hundred beats.
      // 20,000 cycles is over ten times that with the engine's pipelines and the gradient traffic added.
      localparam longint unsigned LookupLimit = 20_000;
      mrb_tbl_desc d;
      mrb_job grad;
      mrb_job look;
      longint rows[$];
      longint unsigned locked_addr;
      int row_bytes;
      int ranges[2];
      int rows_before;
      int written;
      bit slverr;
      bit seen;
      int cycles;
      longint unsigned start;
      longint unsigned posted;
      logic [31:0] dispatched;
      logic [31:0] dispatched_later;
      bit [7:0] patch[];
      bit [7:0] updated[];
      bit [7:0] final_row[];
      bit [31:0] g[];
      bit [31:0] state;
      bit grad_error;
      start_block();
      for (int p = 0; p < 2; p++) begin
        mem[p].latency = 1;
        mem[p].jitter = 5;
        mem[p].write_latency = 1;
        mem[p].write_jitter = 5;
      end
      make_table(0, TbFmtFp32, dim, 5000, 0, d);
      locked_addr = d.row_addr(Locked);
      row_bytes = row_size(d.fmt, d.dim);
      u_host.queue_setup(1, 4, 0, 1, 0);
      u_host.queue_setup(2, 4, 0, 1, 0);

      // host lock of row 17
      u_host.lock_command(0, Locked, 1, slverr, cycles);
      if (slverr) tb_error("lock of row 17 refused");
      u_host.wait_lock_status(0, AckLimit, seen);
      if (!seen) tb_fatal("no lock acknowledge for row 17");
      void'(store.add_watch(locked_addr, d.stride, "row 17 locked by software"));
      store.add_write_watch(locked_addr, d.stride, "row 17 locked by software");

      // SGD job of 200 segments, the first on the locked row
      rows.push_back(Locked);
      for (int s = 1; s < Segments; s++) rows.push_back(FirstRow + s);
      grad = grad_plan_job(2, 0, rows, 0, 2);
      grad.oor = TbOorZero;
      grad.unchecked.push_back(locked_addr);
      for (int p = 0; p < 2; p++)
        ranges[p] = mem[p].count_write_beats(d.row_addr(FirstRow + 1), (Segments - 1) * longint'(d.stride));
      rows_before = sb.rows_checked;
      u_host.grad_job(grad);
      repeat (3000) @(posedge clk);

      // lookup of rows clear of the locked row and the gradient rows
      look = new();
      look.queue = 1;
      look.table_id = 0;
      look.pool = TbPoolSum;
      look.order = TbOrderDeterministic;
      look.out_fmt = TbOutFp32;
      look.tag = $urandom;
      for (int b = 0; b < LookupBags; b++) begin
        longint picks[$];
        int n = urand_range(1, 8);
        while (picks.size() < n) begin
          longint row = 100 + longint'($urandom % 4000);
          if (row >= FirstRow && row < FirstRow + Segments) continue;
          picks.push_back(row);
        end
        look.add_bag(picks);
      end
      written = optim_rows(ranges, row_beat_count(d.fmt, d.dim));
      u_host.read_counter(0, dispatched);
      tb_note($sformatf("lookup posted at cycle %0d, %0d gradient rows written, %0d bags dispatched", cycle, written,
                        dispatched));
      posted = cycle;
      u_host.job(look);

      start = cycle;
      while (sb.jobs_done[1] == 0 && cycle - start < LookupLimit) @(posedge clk);
      if (sb.jobs_done[1] == 0)
        tb_error($sformatf("lookup job of queue 1 not complete %0d cycles after its doorbell with row 17 locked, %0d of %0d vectors written, %0d gradient rows written",
                           LookupLimit, look.next_bag, LookupBags, optim_rows(ranges, row_beat_count(d.fmt, d.dim))));
      else tb_note($sformatf("lookup job complete %0d cycles after its doorbell", cycle - posted));
      u_host.read_counter(0, dispatched_later);
      tb_note($sformatf("%0d bags dispatched since the lookup was posted", dispatched_later - dispatched));
      expect_no_error(1);
      if (sb.jobs_done[2] != 0) tb_error("gradient job record written while its first row was locked by software");
      tb_note($sformatf("%0d gradient rows written before the release", optim_rows(ranges, row_beat_count(d.fmt, d.dim))));

      // new contents of row 17 under the lock, then the release
      patch = new[row_bytes];
      foreach (patch[i]) patch[i] = (i % 4 == 3) ? 8'h3f : 8'($urandom);
      foreach (patch[i]) store.write_byte(locked_addr + i, patch[i]);
      repeat (urand_range(0, 50)) @(posedge clk);
      unwatch(locked_addr);
      foreach (store.write_watches[i])
        if (store.write_watches[i].lo == locked_addr) begin
          store.write_watches.delete(i);
          break;
        end
      u_host.lock_command(0, Locked, 2, slverr, cycles);
      if (slverr) tb_error("release of row 17 refused");
      u_host.wait_lock_status(1, AckLimit, seen);
      if (!seen) tb_fatal("no release acknowledge for row 17");

      // the update of row 17 applies to the row written under the lock
      drain(200_000);
      expect_no_error(2);
      model.grad_of(grad, 0, d.dim, g, grad_error);
      optim_step_of(grad, d, Locked, patch, g, 0, updated, state);
      model.read_bytes(locked_addr, row_bytes, final_row);
      if (final_row == patch) tb_error("row 17 not updated after the release");
      else if (final_row != updated) tb_error("row 17 is not the update of the row written under the lock");
      if (sb.rows_checked - rows_before != Segments - 1)
        tb_error($sformatf("%0d gradient rows checked, %0d expected", sb.rows_checked - rows_before, Segments - 1));
      check_completion_counts();
      check_cpl_producers();
    endtask

    task run_gradlock_test(input string name, output bit known);
      known = 1;
      case (name)
        "grad_lock_dim16": test_grad_lock(16);
        "grad_lock_dim128": test_grad_lock(128);
        default: known = 0;
      endcase
    endtask

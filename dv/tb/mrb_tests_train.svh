    // tests of the training variant

    function bit [31:0] small_rate(int exp_lo, int exp_hi);
      return {1'b0, 8'(127 + urand_range(exp_lo, exp_hi)), 23'($urandom)};
    endfunction

    // distinct random rows below limit
    function void pick_rows(int count, longint unsigned limit, ref longint rows[$], input int spacing = 1);
      bit used[longint];
      rows.delete();
      while (rows.size() < count) begin
        longint row = longint'($urandom % (limit / spacing)) * spacing;
        if (used.exists(row)) continue;
        used[row] = 1;
        rows.push_back(row);
      end
    endfunction

    // one segment per row, each of 1 to max_entries uses of forward bags below vectors
    function mrb_job grad_plan_job(int q, int t, longint rows[$], int optimizer, int max_entries = 6,
                                   int vectors = 100);
      mrb_job j = new();
      j.queue = q;
      j.table_id = t;
      j.op = 2;
      j.pool = TbPoolWsum;
      j.optimizer = optimizer;
      j.oor = TbOorSkip;
      j.idx64 = $urandom % 2;
      j.off64 = $urandom % 2;
      j.tag = $urandom;
      j.lr = small_rate(-9, -5);
      j.eps = small_rate(-30, -20);
      j.seed = $urandom;
      foreach (rows[s]) begin
        longint uses[$];
        bit [31:0] wts[$];
        int n = urand_range(1, max_entries);
        for (int i = 0; i < n; i++) begin
          uses.push_back(longint'($urandom % vectors));
          wts.push_back(random_weight());
        end
        j.add_bag(uses, wts);
        j.seg_rows.push_back(rows[s]);
      end
      return j;
    endfunction

    function mrb_job lookup_rows(int q, int t, longint rows[$], int per_bag, int out_fmt = TbOutFp32);
      mrb_job j = new();
      j.queue = q;
      j.table_id = t;
      j.pool = TbPoolSum;
      j.order = TbOrderDeterministic;
      j.out_fmt = out_fmt;
      j.tag = $urandom;
      for (int b = 0; b < (rows.size() + per_bag - 1) / per_bag; b++) begin
        longint bag[$];
        for (int i = b * per_bag; i < rows.size() && i < (b + 1) * per_bag; i++) bag.push_back(rows[i]);
        j.add_bag(bag);
      end
      return j;
    endfunction

    task wait_records(int q, int count, longint unsigned limit = 500_000);
      longint unsigned start = cycle;
      while (sb.jobs_done[q] < count && cycle - start < limit) @(posedge clk);
      if (sb.jobs_done[q] < count) tb_error($sformatf("queue %0d: %0d of %0d records after %0d cycles", q, sb.jobs_done[q],
                                                      count, limit));
    endtask

    task expect_no_error(int q);
      u_host.expect_reg(u_host.queue_reg(q, u_host.QErrStatus), 0, 32'hff);
    endtask

    task check_cpl_producers();
      logic [31:0] value;
      for (int q = 0; q < 16; q++) begin
        if (sb.jobs_expected[q] == 0) continue;
        u_host.reg_read(u_host.queue_reg(q, u_host.QCplProducer), value);
        if (value[15:0] != 16'(sb.jobs_done[q]))
          tb_error($sformatf("queue %0d CPL_PRODUCER %0d, %0d records written", q, value[15:0], sb.jobs_done[q]));
      end
    endtask

    // SLVERR and DECERR on output writes in mid-job
    task test_out_slverr();
      mrb_tbl_desc d;
      mrb_job jobs[3];
      int bad[3] = '{17, 12, -1};
      start_block();
      make_table(0, TbFmtFp32, 64, 4096, 0, d);
      setup_queues(3);
      for (int q = 0; q < 3; q++) begin
        jobs[q] = random_job(q, 0, d, 40, 8, TbPoolSum, TbOrderDeterministic, q == 1 ? TbOutBf16 : TbOutFp32);
        u_host.place_output(jobs[q]);
      end
      // one line inside bag 17, and bags 30 and 12 of the second job
      store.add_write_error(jobs[0].out_addr + 17 * jobs[0].out_stride(d.dim) + 64, 64, AxiRespSlvErr);
      store.add_write_error(jobs[1].out_addr + 30 * jobs[1].out_stride(d.dim), 64, AxiRespDecErr);
      store.add_write_error(jobs[1].out_addr + 12 * jobs[1].out_stride(d.dim), 64, AxiRespDecErr);
      for (int q = 0; q < 3; q++) u_host.job(jobs[q]);
      drain();
      for (int q = 0; q < 2; q++) expect_error_regs(q, CodeOutWrite, bad[q], jobs[q].tag);
      expect_no_error(2);
      if (mem[0].write_errors_sent + mem[1].write_errors_sent < 3)
        tb_error($sformatf("%0d error responses sent, 3 lines in error", mem[0].write_errors_sent + mem[1].write_errors_sent));
      check_completion_counts();
      check_cpl_producers();
    endtask

    // DECERR on a record write
    task test_cpl_decerr();
      mrb_tbl_desc d;
      mrb_job first;
      mrb_job second;
      logic [31:0] value;
      start_block();
      make_table(1, TbFmtBf16, 32, 1024, 0, d);
      setup_queues(2, 3);
      first = random_job(0, 1, d, 10, 5, TbPoolSum, TbOrderDeterministic);
      second = random_job(0, 1, d, 10, 5, TbPoolSum, TbOrderDeterministic);
      store.add_write_error(u_host.cpl_base[0] + 64 * longint'(u_host.producer[0] % 8), 64, AxiRespDecErr);
      u_host.job(first);
      u_host.job(second);
      u_host.job(random_job(1, 1, d, 10, 5));
      drain();
      expect_error_regs(0, CodeOutWrite, 32'hffff_ffff, first.tag);
      expect_no_error(1);
      if (!first.record_lost) tb_error("the record write in error was answered OKAY");
      check_completion_counts();
      check_cpl_producers();
      u_host.reg_read(u_host.queue_reg(0, u_host.QCplCount), value);
      if (value != 2) tb_error($sformatf("CPL_COUNT %0d after two jobs, one record lost", value));
    endtask

    // a full completion ring stops intake of its queue only
    task test_cpl_full();
      mrb_tbl_desc d;
      logic [31:0] value;
      start_block();
      make_table(2, TbFmtFp32, 32, 2048, 0, d);
      setup_queues(2, 2);
      u_host.auto_consume[0] = 0;
      for (int i = 0; i < 7; i++) u_host.job(random_job(0, 2, d, 6, 4));
      for (int i = 0; i < 3; i++) u_host.job(random_job(1, 2, d, 20, 6));
      wait_records(0, 4);
      wait_records(1, 3);
      repeat (8000) @(posedge clk);
      if (sb.jobs_done[0] != 4) tb_error($sformatf("%0d records in a ring of 4 entries with none consumed", sb.jobs_done[0]));
      u_host.expect_reg(u_host.queue_reg(0, u_host.QConsumer), 4, 32'hffff);
      u_host.expect_reg(u_host.queue_reg(0, u_host.QCplProducer), 4, 32'hffff);

      // two entries freed let exactly two more jobs in
      u_host.consume_records(0, 2);
      wait_records(0, 6);
      repeat (8000) @(posedge clk);
      if (sb.jobs_done[0] != 6) tb_error($sformatf("%0d records after two entries were freed", sb.jobs_done[0]));
      u_host.expect_reg(u_host.queue_reg(0, u_host.QConsumer), 6, 32'hffff);
      u_host.auto_consume[0] = 1;
      drain();
      check_completion_counts();
      check_cpl_producers();
    endtask

    // a job posted after the previous job's record lands last on the shared output array
    task test_out_overlap();
      mrb_tbl_desc d;
      mrb_job jobs[3];
      start_block();
      make_table(3, TbFmtFp16, 48, 1024, 0, d);
      setup_queues(2);
      for (int i = 0; i < 3; i++) begin
        jobs[i] = random_job(i % 2, 3, d, 24, 6, -1, TbOrderDeterministic, TbOutFp32);
        if (jobs[i].pool == TbPoolMax) jobs[i].pool = TbPoolSum;
        if (i > 0) jobs[i].out_addr = jobs[0].out_addr;
        u_host.job(jobs[i]);
        wait_records(i % 2, i / 2 + 1);
        // software has seen the record once it is consumed
        while (u_host.cpl_consumed[i % 2] != 16'(i / 2 + 1)) @(posedge clk);
      end
      drain();
      for (int b = 0; b < jobs[2].num_bags(); b++) begin
        int bytes = d.dim * 4;
        longint unsigned stride = jobs[2].out_stride(d.dim);
        for (int i = 0; i < bytes; i++) begin
          int line = int'((longint'(b) * stride + i) / 64);
          bit [7:0] want = jobs[2].vec_lines[line][8*((b*stride+i)%64)+:8];
          if (store.read_byte(jobs[2].out_addr + b * stride + i) != want) begin
            tb_error($sformatf("bag %0d byte %0d of the shared array does not hold the last job's vector", b, i));
            break;
          end
        end
      end
      check_completion_counts();
    endtask

    // reset under write traffic, then a doorbell in the first working cycle
    task test_reset_writes();
      mrb_tbl_desc d;
      mrb_job j;
      longint version;
      longint unsigned start;
      logic [31:0] value;
      start_block();
      make_table(6, TbFmtFp32, 256, 4096, 0, d);
      setup_queues(4);
      sink.mode = mrb_stream_sink::ReadyRandom;
      sink.ready_pct = 30;
      for (int q = 0; q < 4; q++) u_host.job(random_job(q, 6, d, 200, 4, TbPoolSum, -1, TbOutFp32));
      start = cycle;
      while (mem[0].writes_outstanding + mem[1].writes_outstanding < 4 && cycle - start < 200_000) @(posedge clk);
      if (mem[0].writes_outstanding + mem[1].writes_outstanding == 0) tb_error("no write outstanding to cut by the reset");
      repeat (urand_range(0, 20)) @(posedge clk);
      apply_reset(urand_range(1, 30));
      sink.ready_pct = 75;

      u_host.ring_log2[0] = 4;
      u_host.ring_base[0] = u_host.alloc(128 * 16 + 128, 128) & ~64'h7f;
      u_host.heap += 4096;
      j = random_job(0, 6, d, 20, 8);
      j.out_addr = u_host.alloc(1024 * 20 + 64, 64);
      store.add_window(j.out_addr, 20, 1024, 1024, "output of the job after reset");
      u_host.job_place(j, 0);
      j.doorbell_cycle = cycle;
      sb.expect_job(j);
      u_host.producer[0] = 1;
      wait_ready();
      u_host.reg_write(u_host.queue_reg(0, u_host.QDoorbell), 32'h1, 1);
      u_host.expect_reg(u_host.queue_reg(0, u_host.QCplProducer), 0);
      u_host.expect_reg(u_host.queue_reg(0, u_host.QCplConsumer), 0);
      u_host.tbl_load(6, d, version);
      j.min_version = version;
      u_host.reg_write(u_host.queue_reg(0, u_host.QRingBaseLo), u_host.ring_base[0][31:0]);
      u_host.reg_write(u_host.queue_reg(0, u_host.QRingBaseHi), {16'h0, u_host.ring_base[0][47:32]});
      u_host.reg_write(u_host.queue_reg(0, u_host.QRingSize), 4);
      u_host.reg_write(u_host.queue_reg(0, u_host.QConfig), 32'h101);
      drain();
      check_completion_counts();
      check_cpl_producers();
      u_host.reg_read(u_host.queue_reg(0, u_host.QConsumer), value);
      if (value[15:0] != 1) tb_error($sformatf("CONSUMER %0d after one job", value[15:0]));
    endtask

    // gradient jobs on FP32, BF16 and FP16 tables; lookups before and after see the rows they must
    task test_grad(int optimizer);
      mrb_tbl_desc d[3];
      mrb_job grads[3];
      longint rows[3][$];
      start_block();
      setup_queues(6);
      for (int fmt = 0; fmt < 3; fmt++) begin
        make_table(fmt, fmt, 8 * urand_range(1, 40), 1000, 0, d[fmt]);
        pick_rows(40, 1000, rows[fmt]);
        u_host.job(lookup_rows(fmt, fmt, rows[fmt], 3));
      end
      drain();
      for (int fmt = 0; fmt < 3; fmt++) begin
        longint seg_rows[$] = rows[fmt];
        // one row twice, so the second update reads the first one's result
        seg_rows.push_back(rows[fmt][5]);
        grads[fmt] = grad_plan_job(fmt, fmt, seg_rows, optimizer);
        u_host.grad_job(grads[fmt]);
      end
      drain();
      for (int fmt = 0; fmt < 3; fmt++) u_host.job(lookup_rows(3 + fmt, fmt, rows[fmt], 3));
      drain();
      if (sb.rows_checked < 3 * 40) tb_error($sformatf("only %0d updated rows checked", sb.rows_checked));
      check_completion_counts();
      check_cpl_producers();
      write_grad_dump(grads, dump_path(optimizer == 1 ? "grad_adagrad" : "grad_sgd"));
    endtask

    task write_grad_dump(mrb_job jobs[3], string path, bit from_model = 0);
      int fd = $fopen(path, "w");
      int written = 0;
      if (fd == 0) begin
        tb_error($sformatf("cannot write %s", path));
        return;
      end
      foreach (jobs[n]) begin
        mrb_job j = jobs[n];
        mrb_tbl_desc d = model.versions[j.table_id][j.min_version];
        longint unsigned stride = longint'((4 * d.dim + 63) / 64 * 64);
        bit seen_row[longint];
        for (int s = j.plan.status.size() - 1; s >= 0; s--) begin
          if (j.plan.status[s] != SegUpdate || seen_row.exists(j.seg_rows[s])) continue;
          seen_row[j.seg_rows[s]] = 1;
          $fwrite(fd, "opt %0d %0d %0d %08h %08h %08h %0d %08h %0d\n", d.fmt, d.dim, j.optimizer, j.lr, j.eps, j.seed,
                  j.seg_rows[s], j.plan.old_state[s], j.bag_rows(s));
          for (longint unsigned k = j.offsets[s]; k < j.offsets[s+1]; k++) begin
            $fwrite(fd, "entry %08h ", j.weights[k]);
            for (int i = 0; i < d.dim; i++) $fwrite(fd, "%08h", store.read32(j.grad_addr + longint'(j.indices[k]) * stride + 4 * i));
            $fwrite(fd, "\n");
          end
          $fwrite(fd, "old ");
          foreach (j.plan.old_row[s][i]) $fwrite(fd, "%02h", j.plan.old_row[s][i]);
          $fwrite(fd, "\nnew ");
          foreach (j.plan.old_row[s][i])
            $fwrite(fd, "%02h", from_model ? j.plan.new_row[s][i] : store.read_byte(j.plan.row_addr[s] + i));
          $fwrite(fd, "\nstate %08h\n", j.optimizer == 0 ? 32'h0 : from_model ? j.plan.new_state[s] :
                  store.read32(j.plan.state_addr[s]));
          written++;
        end
      end
      $fclose(fd);
      tb_note($sformatf("%0d row updates written to %s", written, path));
      if (written == 0) tb_error("no row updates to dump");
      else if ($system($sformatf("python3 dv/py/check_numpy.py --optim %s", path)) != 0)
        tb_error($sformatf("NumPy check failed on %s", path));
    endtask

    // optimizer model results in the dump format, so the NumPy check judges the model itself
    task test_optim_model_dump();
      for (int optimizer = 0; optimizer < 2; optimizer++) begin
        mrb_job jobs[3];
        for (int fmt = 0; fmt < 3; fmt++) begin
          mrb_tbl_desc d = new();
          longint rows[$];
          int t = 3 * optimizer + fmt;
          d.fmt = fmt;
          d.dim = 8 * urand_range(1, 64);
          d.rows = 300;
          d.stride = min_stride(d.fmt, d.dim);
          d.base = table_heap;
          table_heap += 64'h10_0000;
          void'(store.add_region(d.base, d.rows, d.stride, d.dim, d.fmt, fmt == 0 ? 0 : 1, {$urandom, $urandom}));
          model.versions[t].push_back(d);
          pick_rows(30, 300, rows);
          jobs[fmt] = grad_plan_job(fmt, t, rows, optimizer, 5, 50);
          if (fmt == 2) jobs[fmt].lr = small_rate(-2, 1);
          jobs[fmt].min_version = 1;
          jobs[fmt].grad_addr = u_host.alloc(longint'((4 * d.dim + 63) / 64 * 64) * 50 + 64, 64);
          void'(store.add_region(jobs[fmt].grad_addr, 50, (4 * d.dim + 63) / 64 * 64, d.dim, TbFmtFp32, 1,
                                 {$urandom, $urandom}));
          jobs[fmt].state_addr = u_host.alloc(4 * 301, 64);
          foreach (rows[s]) store.write32(jobs[fmt].state_addr + 4 * rows[s], small_rate(-8, 2));
          model.plan_grad(jobs[fmt], d);
        end
        write_grad_dump(jobs, dump_path(optimizer == 1 ? "optim_model_adagrad" : "optim_model_sgd"), 1);
      end
    endtask

    // MAX pooling and an INT8 table are rejected and write nothing
    task test_grad_reject();
      mrb_tbl_desc d[2];
      mrb_job jobs[2];
      longint rows[$];
      start_block();
      setup_queues(2);
      make_table(0, TbFmtFp32, 32, 500, 0, d[0]);
      make_table(1, TbFmtInt8, 32, 500, 0, d[1]);
      pick_rows(10, 500, rows);
      jobs[0] = grad_plan_job(0, 0, rows, 1);
      jobs[0].pool = TbPoolMax;
      jobs[1] = grad_plan_job(1, 1, rows, 0);
      for (int q = 0; q < 2; q++) u_host.grad_job(jobs[q]);
      drain();
      // the first bad bag of a rejected job is undefined
      for (int q = 0; q < 2; q++) begin
        logic [31:0] code;
        logic [31:0] bag;
        logic [31:0] tag;
        u_host.read_error(q, code, bag, tag);
        if (code[7:0] != CodeBadDesc || tag != jobs[q].tag)
          tb_error($sformatf("queue %0d ERR_STATUS 0x%0h ERR_TAG 0x%0h after a rejected gradient job", q, code, tag));
      end
      check_completion_counts();
    endtask

    // stochastic rounding: updates far below half a BF16 ulp still move the rows, on average by the FP32 amount
    task test_grad_sr();
      mrb_tbl_desc d;
      longint rows[$];
      int steps = 64;
      int dim = 64;
      real drift_sum = 0.0;
      real err_sum = 0.0;
      int moved = 0;
      int count = 0;
      real bound;
      real lr_real;
      bit [7:0] start_rows[$][];
      longint unsigned grad_addr;
      void'($value$plusargs("SR_STEPS=%d", steps));
      start_block();
      setup_queues(1, 4);
      make_table(4, TbFmtBf16, dim, 256, 0, d);
      pick_rows(16, 256, rows);
      // every gradient element 1.0, so each step subtracts exactly lr = 2^-12
      grad_addr = u_host.alloc(256, 64);
      for (int i = 0; i < dim; i++) store.write32(grad_addr + 4 * i, 32'h3f80_0000);
      foreach (rows[r]) begin
        bit [7:0] bytes[];
        model.read_bytes(d.row_addr(rows[r]), 2 * dim, bytes);
        // elements in [1, 2) so a BF16 ulp is 2^-7
        for (int i = 0; i < dim; i++) begin
          bytes[2*i+1] = 8'h3f;
          bytes[2*i] = 8'h80 | 8'($urandom % 128);
        end
        foreach (bytes[i]) store.write_byte(d.row_addr(rows[r]) + i, bytes[i]);
        start_rows.push_back(bytes);
      end
      for (int step = 0; step < steps; step++) begin
        mrb_job j = new();
        j.queue = 0;
        j.table_id = 4;
        j.op = 2;
        j.pool = TbPoolSum;
        j.optimizer = 0;
        j.tag = step;
        j.lr = 32'h3980_0000;
        j.seed = $urandom;
        j.grad_addr = grad_addr;
        foreach (rows[r]) begin
          j.add_bag({0}, {32'h3f80_0000});
          j.seg_rows.push_back(rows[r]);
        end
        u_host.grad_job(j);
      end
      drain(3_000_000);
      lr_real = 2.0 ** -12;
      foreach (rows[r])
        for (int i = 0; i < dim; i++) begin
          real start = f2r(b2f({start_rows[r][2*i+1], start_rows[r][2*i]}));
          real final_value = f2r(b2f({store.read_byte(d.row_addr(rows[r]) + 2 * i + 1), store.read_byte(d.row_addr(rows[r]) + 2 * i)}));
          real reference = start - steps * lr_real;
          drift_sum += start - final_value;
          err_sum += final_value - reference;
          if (final_value != start) moved++;
          count++;
        end
      // each step adds an independent zero-mean error of at most one ulp, so the sd of the mean is below
      // sqrt(steps) * ulp / 2 / sqrt(count); six of them bound the mean
      bound = 6.0 * $sqrt(real'(steps)) * (2.0 ** -7) / 2.0 / $sqrt(real'(count));
      tb_note($sformatf("SR: mean drift %g (FP32 %g), mean error %g, bound %g, %0d of %0d elements moved",
                        drift_sum / count, steps * lr_real, err_sum / count, bound, moved, count));
      if (err_sum / count > bound || err_sum / count < -bound)
        tb_error($sformatf("mean BF16 error %g against the FP32 run is beyond %g", err_sum / count, bound));
      if (moved < count / 2) tb_error($sformatf("only %0d of %0d elements moved", moved, count));
      check_completion_counts();
    endtask

    // segment rows out of range after a commit to a smaller table
    task test_grad_oor();
      mrb_tbl_desc d;
      mrb_tbl_desc shrunk;
      mrb_job jobs[3];
      longint version;
      int first_oor[3];
      longint all_rows[$];
      start_block();
      setup_queues(3);
      make_table(5, TbFmtFp32, 32, 1000, 0, d);
      shrunk = d.copy();
      shrunk.rows = 500;
      u_host.tbl_load(5, shrunk, version);
      pick_rows(90, 1000, all_rows);
      for (int q = 0; q < 3; q++) begin
        longint rows[$] = all_rows[30*q:30*q+29];
        first_oor[q] = -1;
        foreach (rows[s]) if (rows[s] >= 500 && first_oor[q] < 0) first_oor[q] = s;
        jobs[q] = grad_plan_job(q, 5, rows, q == 1);
        jobs[q].oor = q;
        // reads of rows beyond the new count are a failure
        foreach (rows[s])
          if (rows[s] >= 500)
            void'(store.add_watch(d.row_addr(rows[s]), min_stride(d.fmt, d.dim), $sformatf("row %0d beyond the row count", rows[s])));
      end
      for (int q = 0; q < 3; q++) u_host.grad_job(jobs[q]);
      drain();
      store.drop_watches();
      expect_no_error(0);
      expect_no_error(1);
      expect_error_regs(2, CodeIndexRange, first_oor[2], jobs[2].tag);
      check_completion_counts();
    endtask

    // error responses on row, state and gradient reads and writes
    task test_grad_errors();
      mrb_tbl_desc d;
      mrb_job jobs[5];
      int bad[5];
      int codes[5] = '{CodeOptimMem, CodeOptimMem, CodeOptimMem, CodeOptimMem, CodeRowRead};
      longint all_rows[$];
      start_block();
      setup_queues(5);
      make_table(6, TbFmtFp32, 64, 4000, 0, d);
      // rows 16 apart keep every state word alone in its line, and no two jobs share a row
      pick_rows(60, 4000, all_rows, 16);
      for (int q = 0; q < 5; q++) begin
        longint rows[$] = all_rows[12*q:12*q+11];
        jobs[q] = grad_plan_job(q, 6, rows, q == 2 || q == 3 || q == 4);
      end
      // errors are placed once the arrays exist, so the jobs are placed by hand below
      for (int q = 0; q < 5; q++) begin
        mrb_job j = jobs[q];
        bad[q] = urand_range(2, 8);
        case (q)
          0: store.add_error(d.row_addr(j.seg_rows[bad[q]]), 64, AxiRespSlvErr);
          1: store.add_write_error(d.row_addr(j.seg_rows[bad[q]]) + 64 * urand_range(0, 3), 64, AxiRespSlvErr);
          default: ;
        endcase
      end
      for (int q = 0; q < 5; q++) begin
        mrb_job j = jobs[q];
        if (q >= 2) begin
          // state and gradient arrays are allocated here so their errors are known when the job is planned
          mrb_tbl_desc active = model.active(6);
          j.state_addr = u_host.alloc(4 * (active.rows + 1), 64);
          if (q == 4) begin
            longint vectors = 0;
            longint vector = j.indices[j.offsets[bad[q]]];
            int first = bad[q];
            foreach (j.indices[i]) if (j.indices[i] + 1 > vectors) vectors = j.indices[i] + 1;
            j.grad_addr = u_host.alloc(256 * vectors + 64, 64);
            void'(store.add_region(j.grad_addr, vectors, 256, 64, TbFmtFp32, 0, {$urandom, $urandom}));
            store.add_error(j.grad_addr + 256 * longint'(vector), 64, AxiRespDecErr);
            // a later row read error does not change the code
            store.add_error(d.row_addr(j.seg_rows[bad[q] + 2]), 64, AxiRespSlvErr);
            for (int s = bad[q] - 1; s >= 0; s--)
              for (longint unsigned k = j.offsets[s]; k < j.offsets[s+1]; k++) if (j.indices[k] == vector) first = s;
            bad[q] = first;
          end else begin
            for (int s = 0; s < j.seg_rows.size(); s++)
              store.write32(j.state_addr + 4 * j.seg_rows[s], {1'b0, 8'(127 + urand_range(-6, 1)), 23'($urandom)});
            if (q == 2) store.add_error(j.state_addr + 4 * j.seg_rows[bad[q]], 4, AxiRespSlvErr);
            else store.add_write_error(j.state_addr + 4 * j.seg_rows[bad[q]], 4, AxiRespDecErr);
          end
        end
        u_host.grad_job(j);
      end
      drain();
      for (int q = 0; q < 5; q++) expect_error_regs(q, codes[q], bad[q], jobs[q].tag);
      check_completion_counts();
    endtask

    // one row used by more than 65,535 forward bags is one segment with one update
    task test_grad_long();
      mrb_tbl_desc d;
      mrb_job j;
      int uses = 70_000;
      longint rows[$];
      max_cycles = 6_000_000;
      start_block();
      setup_queues(1);
      make_table(7, TbFmtFp32, 8, 100, 0, d);
      pick_rows(3, 100, rows);
      j = grad_plan_job(0, 7, rows, 1, 3, 10);
      j.offsets.delete();
      j.indices.delete();
      j.weights.delete();
      j.offsets.push_back(0);
      for (int s = 0; s < 3; s++) begin
        longint picks[$];
        bit [31:0] wts[$];
        int n = s == 1 ? uses : 4;
        for (int i = 0; i < n; i++) begin
          picks.push_back(s == 1 ? longint'(i) : longint'($urandom % 1000));
          wts.push_back({1'b0, 8'(127 - 16), 23'($urandom)});
        end
        j.add_bag(picks, wts);
      end
      u_host.grad_job(j);
      drain(5_000_000);
      if (sb.rows_checked != 3) tb_error($sformatf("%0d rows checked, 3 updated", sb.rows_checked));
      check_completion_counts();
    endtask

    // gathers of rows under update see the old or the new row whole
    task test_grad_race();
      mrb_tbl_desc d;
      longint hot[$];
      start_block();
      setup_queues(4);
      make_table(8, TbFmtFp32, 64, 2048, 0, d);
      pick_rows(32, 2000, hot);
      u_host.grad_as_patch = 1;
      fork
        begin
          for (int round = 0; round < 6; round++) begin
            for (int q = 1; q < 4; q++) begin
              mrb_job j = random_job(q, 8, d, 16, 5, TbPoolSum, TbOrderDeterministic);
              for (int b = 0; b < j.num_bags(); b++) begin
                for (longint unsigned k = j.offsets[b]; k < j.offsets[b+1]; k++)
                  if (j.indices[k] inside {hot}) j.indices[k] = 2047 - j.indices[k] % 7;
                if (j.offsets[b+1] > j.offsets[b]) j.indices[j.offsets[b]] = hot[$urandom % hot.size()];
              end
              u_host.job(j);
            end
            repeat (urand_range(300, 1200)) @(posedge clk);
          end
        end
        begin
          repeat (1500) @(posedge clk);
          for (int round = 0; round < 4; round++) begin
            longint rows[$];
            for (int i = 0; i < 8; i++) rows.push_back(hot[8*round+i]);
            u_host.grad_job(grad_plan_job(0, 8, rows, round % 2));
            repeat (urand_range(500, 2000)) @(posedge clk);
          end
        end
      join
      drain();
      u_host.grad_as_patch = 0;
      check_completion_counts();
    endtask

    // a row patch and an optimizer update of one row, each seeing the other's whole write
    task test_grad_patch();
      mrb_tbl_desc d;
      start_block();
      setup_queues(1);
      make_table(9, TbFmtFp32, 32, 512, 0, d);
      for (int round = 0; round < 4; round++) begin
        longint rows[$];
        mrb_job j;
        longint target;
        bit [7:0] patch[];
        bit [7:0] updated[];
        bit [7:0] seen[];
        bit [31:0] state;
        bit [31:0] g[];
        bit grad_error;
        pick_rows(12, 512, rows);
        target = rows[urand_range(0, 11)];
        j = grad_plan_job(0, 9, rows, round % 2);
        j.unchecked.push_back(d.row_addr(target));
        patch = new[row_size(d.fmt, d.dim)];
        foreach (patch[i]) patch[i] = (i % 4 == 3) ? 8'h3f : 8'($urandom);
        fork
          u_host.grad_job(j);
          begin
            repeat (urand_range(0, 400)) @(posedge clk);
            u_host.row_patch(9, target, patch);
          end
        join
        drain();
        // the update applied to the patched row, or the patch over the update
        foreach (j.seg_rows[s])
          if (j.seg_rows[s] == target) begin
            model.grad_of(j, s, d.dim, g, grad_error);
            optim_step_of(j, d, target, patch, g, j.plan.old_state[s], updated, state);
          end
        model.read_bytes(d.row_addr(target), patch.size(), seen);
        if (seen != patch && seen != updated)
          tb_error($sformatf("round %0d: row %0d is neither the patch nor the update of the patch", round, target));
        model.patches.delete();
        model.row_image.delete();
      end
      check_completion_counts();
    endtask

    task optim_step_of(mrb_job j, mrb_tbl_desc d, longint row, bit [7:0] old_row[], bit [31:0] g[], bit [31:0] state,
                       output bit [7:0] new_row[], output bit [31:0] new_state);
      model.optim_step(j, d, row, old_row, g, state, new_row, new_state);
    endtask

    // forward row 91 and gradient vector 91 of one table stay apart
    task test_grad_keys();
      mrb_tbl_desc d;
      start_block();
      setup_queues(3);
      make_table(10, TbFmtFp32, 64, 1024, 0, d);
      for (int round = 0; round < 4; round++) begin
        longint rows[$];
        mrb_job g;
        mrb_job look = new();
        look.queue = 1;
        look.table_id = 10;
        look.order = TbOrderDeterministic;
        look.tag = $urandom;
        for (int b = 0; b < 30; b++) look.add_bag({91, 91, longint'(urand_range(0, 90))});
        pick_rows(10, 400, rows);
        foreach (rows[s]) rows[s] += 500;
        g = grad_plan_job(0, 10, rows, round % 2, 4, 100);
        foreach (g.indices[k]) if (k % 2 == 0) g.indices[k] = 91;
        u_host.job(look);
        u_host.grad_job(g);
        u_host.job(lookup_rows(2, 10, {91, 91, 92}, 3));
        drain();
      end
      check_completion_counts();
    endtask

    // the version of a gradient job stays unretired while its rows are being written
    task test_grad_retire();
      mrb_tbl_desc d;
      mrb_tbl_desc next;
      mrb_job j;
      longint rows[$];
      longint version;
      logic [31:0] retired;
      longint unsigned start;
      int samples = 0;
      start_block();
      setup_queues(1);
      make_table(11, TbFmtFp32, 128, 2000, 0, d);
      pick_rows(60, 2000, rows);
      j = grad_plan_job(0, 11, rows, 1, 20, 400);
      u_host.grad_job(j);
      // the next version has other memory, so a late write to the old rows is caught once it is retired
      next = d.copy();
      next.base = table_heap;
      table_heap = (next.base + next.rows * longint'(next.stride) + 4095) & ~64'hfff;
      void'(store.add_region(next.base, next.rows, next.stride, next.dim, next.fmt, 0, {$urandom, $urandom}));
      foreach (rows[s]) store.add_row_window(next.row_addr(rows[s]), row_size(next.fmt, next.dim));
      start = cycle;
      while (mem[0].writes_total + mem[1].writes_total == 0 && cycle - start < 100_000) @(posedge clk);
      u_host.tbl_load(11, next, version);
      // segments after the commit may use the new version, whose rows are not checked
      foreach (j.plan.row_addr[s]) j.unchecked.push_back(j.plan.row_addr[s]);
      while (sb.outstanding() != 0 && cycle - start < 1_000_000) begin
        u_host.reg_read(u_host.table_reg(11, u_host.TRetired), retired);
        samples++;
        if (retired > 32'(j.min_version)) begin
          store.add_write_watch(d.base, d.rows * longint'(d.stride), "rows of a retired version");
          void'(store.add_watch(d.base, d.rows * longint'(d.stride), "rows of a retired version"));
          break;
        end
      end
      drain();
      store.drop_watches();
      store.write_watches.delete();
      u_host.expect_reg(u_host.table_reg(11, u_host.TRetired), 32'(version));
      tb_note($sformatf("%0d RETIRED samples", samples));
      check_completion_counts();
    endtask

    // reset while the optimizer holds rows; bytes cut by the reset hold their old or new value
    task test_grad_reset();
      mrb_tbl_desc d;
      mrb_job jobs[2];
      longint rows[$];
      longint version;
      longint unsigned start;
      start_block();
      setup_queues(2);
      make_table(12, TbFmtFp32, 128, 4000, 0, d);
      pick_rows(200, 4000, rows, 16);
      for (int q = 0; q < 2; q++) begin
        longint part[$];
        for (int s = 0; s < 100; s++) part.push_back(rows[100*q+s]);
        jobs[q] = grad_plan_job(q, 12, part, 1, 4, 200);
        u_host.grad_job(jobs[q]);
      end
      start = cycle;
      while (mem[0].writes_total + mem[1].writes_total < 20 && cycle - start < 300_000) @(posedge clk);
      if (mem[0].writes_outstanding + mem[1].writes_outstanding == 0) tb_note("no write outstanding at the reset");
      apply_reset(urand_range(1, 20));
      wait_ready();
      foreach (jobs[q])
        foreach (jobs[q].plan.row_addr[s]) begin
          mrb_grad_plan plan = jobs[q].plan;
          bit [31:0] state = store.read32(plan.state_addr[s]);
          for (int i = 0; i < plan.old_row[s].size(); i++) begin
            bit [7:0] seen = store.read_byte(plan.row_addr[s] + i);
            if (seen != plan.old_row[s][i] && seen != plan.new_row[s][i]) begin
              tb_error($sformatf("row %0d byte %0d is 0x%0h after the reset, old 0x%0h new 0x%0h", jobs[q].seg_rows[s], i,
                                 seen, plan.old_row[s][i], plan.new_row[s][i]));
              break;
            end
          end
          for (int b = 0; b < 4; b++)
            if (state[8*b+:8] != plan.old_state[s][8*b+:8] && state[8*b+:8] != plan.new_state[s][8*b+:8])
              tb_error($sformatf("row %0d state 0x%0h after the reset, old 0x%0h new 0x%0h", jobs[q].seg_rows[s], state,
                                 plan.old_state[s], plan.new_state[s]));
        end

      // the block works again from its reset state on the same rows
      u_host.tbl_load(12, d, version);
      setup_queues(2);
      for (int q = 0; q < 2; q++) begin
        longint part[$];
        mrb_job j;
        for (int s = 0; s < 20; s++) part.push_back(rows[100*q+s]);
        j = grad_plan_job(q, 12, part, 1, 4, 200);
        j.state_addr = jobs[q].state_addr;
        u_host.grad_job(j);
      end
      drain();
      check_completion_counts();
      check_cpl_producers();
    endtask

    task run_train_test(input string name, output bit known);
      known = 1;
      case (name)
        "out_slverr": test_out_slverr();
        "cpl_decerr": test_cpl_decerr();
        "cpl_full": test_cpl_full();
        "out_overlap": test_out_overlap();
        "reset_writes": test_reset_writes();
        "grad_sgd": test_grad(0);
        "grad_adagrad": test_grad(1);
        "grad_reject": test_grad_reject();
        "grad_sr": test_grad_sr();
        "grad_oor": test_grad_oor();
        "grad_errors": test_grad_errors();
        "grad_long": test_grad_long();
        "grad_race": test_grad_race();
        "grad_patch": test_grad_patch();
        "grad_keys": test_grad_keys();
        "grad_retire": test_grad_retire();
        "grad_reset": test_grad_reset();
        "optim_model_dump": test_optim_model_dump();
        default: run_gradlock_test(name, known);
      endcase
    endtask

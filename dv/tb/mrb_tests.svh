    // reset asserted between edges, released later by its own thread so wait_ready sees the release
    task apply_reset(int cycles = 20);
      // an edge on rst_n at time 0 too, since a reset level from the start triggers no asynchronous reset
      #0.3;
      rst_n = 0;
      sb.reset();
      model.reset();
      store.drop_watches();
      u_host.reset_state();
      fork
        begin
          repeat (cycles) @(posedge clk);
          #0.6;
          rst_n = 1;
        end
      join_none
    endtask

    // release reset and wait to the third rising edge, where the ports start working
    task wait_ready();
      @(posedge rst_n);
      repeat (3) @(posedge clk);
    endtask

    // tables
    task make_table(input int t, input int fmt, input int dim, input longint unsigned rows, input int kind,
                              output mrb_tbl_desc d, input int extra_stride = -1);
      longint version;
      d = new();
      d.fmt = fmt;
      d.dim = dim;
      d.rows = rows;
      d.stride = min_stride(fmt, dim) + 64 * (extra_stride >= 0 ? extra_stride : (chance(30) ? urand_range(1, 3) : 0));
      d.base = table_heap + 64 * urand_range(0, 63);
      table_heap = (d.base + rows * longint'(d.stride) + 4095) & ~64'hfff;
      void'(store.add_region(d.base, rows, d.stride, dim, fmt, kind, {$urandom, $urandom}));
      u_host.tbl_load(t, d, version);
    endtask

    function bit [31:0] random_weight();
      return {1'($urandom), 8'(127 + urand_range(-3, 2)), 23'($urandom)};
    endfunction

    function mrb_job random_job(int q, int t, mrb_tbl_desc d, int bags, int max_rows, int pool = -1,
                                          int order = -1, int out_fmt = -1);
      mrb_job j = new();
      j.queue = q;
      j.table_id = t;
      j.pool = pool >= 0 ? pool : urand_range(0, 3);
      j.order = order >= 0 ? order : urand_range(0, 1);
      j.out_fmt = out_fmt >= 0 ? out_fmt : urand_range(0, 2);
      j.oor = TbOorZero;
      j.idx64 = $urandom % 2;
      j.off64 = $urandom % 2;
      j.tag = $urandom;
      for (int b = 0; b < bags; b++) begin
        longint rows[$];
        bit [31:0] wts[$];
        int n = urand_range(0, max_rows);
        for (int i = 0; i < n; i++) begin
          rows.push_back(longint'($urandom % d.rows));
          wts.push_back(random_weight());
        end
        j.add_bag(rows, wts);
      end
      return j;
    endfunction

    task setup_queues(int count, int log2_entries = 4);
      for (int q = 0; q < count; q++) u_host.queue_setup(q, log2_entries, 0, 1, 0);
    endtask

    task drain(longint unsigned limit = 1_000_000);
      u_host.wait_jobs(limit);
    endtask

    // the count follows the record by up to CplCountLag cycles
    task check_completion_counts();
      localparam int CplCountLag = 16;
      logic [31:0] value;
      repeat (CplCountLag) @(posedge clk);
      for (int q = 0; q < 16; q++) begin
        if (sb.jobs_expected[q] == 0) continue;
        u_host.reg_read(u_host.queue_reg(q, u_host.QCplCount), value);
        if (value != 32'(sb.jobs_done[q]))
          tb_error($sformatf("queue %0d CPL_COUNT %0d, %0d records seen", q, value, sb.jobs_done[q]));
      end
    endtask

    task expect_error_regs(int q, int code, int bag, bit [31:0] tag);
      logic [31:0] value_code;
      logic [31:0] value_bag;
      logic [31:0] value_tag;
      u_host.read_error(q, value_code, value_bag, value_tag);
      if (value_code[7:0] != 8'(code) || value_bag != 32'(bag) || value_tag != tag)
        tb_error($sformatf("queue %0d ERR_STATUS 0x%0h ERR_BAG 0x%0h ERR_TAG 0x%0h, expected 0x%0h 0x%0h 0x%0h", q,
                           value_code, value_bag, value_tag, code, bag, tag));
    endtask

    // model checks against the worked cases
    task test_model_selftest();
      int fd;
      string path = "dv/tests/cases/fp_cases.txt";
      string line;
      string op;
      int checked = 0;
      void'($value$plusargs("CASES=%s", path));
      fd = $fopen(path, "r");
      if (fd == 0) begin
        tb_error($sformatf("cannot open %s", path));
        return;
      end
      while ($fgets(line, fd)) begin
        bit [31:0] a;
        bit [31:0] b;
        bit [31:0] c;
        bit [31:0] expect_bits;
        bit [31:0] got;
        if (line.len() > 0 && line.getc(line.len() - 1) == "\n") line = line.substr(0, line.len() - 2);
        if (line.len() < 3 || line.substr(0, 0) == "#") continue;
        void'($sscanf(line, "%s", op));
        case (op)
          "add", "mul", "max": begin
            void'($sscanf(line, "%s %h %h %h", op, a, b, expect_bits));
            got = op == "add" ? f32_add(a, b) : op == "mul" ? f32_mul(a, b) : f32_max(a, b);
          end
          "f2b", "f2h", "h2f", "recip": begin
            void'($sscanf(line, "%s %h %h", op, a, expect_bits));
            got = op == "f2b" ? 32'(f2b(a)) : op == "f2h" ? 32'(f2h(a)) : op == "h2f" ? h2f(a[15:0]) : f32_recip(int'(a));
          end
          "deq": begin
            void'($sscanf(line, "%s %h %h %h %h", op, a, b, c, expect_bits));
            got = dequant(int'(a), b[15:0], c[15:0]);
          end
          "pool": begin
            string mode;
            int n;
            int fields;
            bit [31:0] vals[5];
            mrb_job j = new();
            mrb_tbl_desc d = new();
            mrb_bag_result r;
            longint rows[$];
            // the simulator returns -1 when the line ends before the last conversion
            fields = $sscanf(line, "%s %s %d %h %h %h %h %h", op, mode, n, vals[0], vals[1], vals[2], vals[3], vals[4]);
            if (n < 1 || n > 4 || (fields != n + 4 && fields != -1)) begin
              tb_error($sformatf("malformed case: %s", line));
              continue;
            end
            expect_bits = vals[n];
            d.base = 64'h0000_0800_0000;
            d.rows = n;
            d.dim = 8;
            d.fmt = TbFmtFp32;
            d.stride = 64;
            for (int i = 0; i < n; i++) begin
              for (int e = 0; e < 8; e++) store.write32(d.base + 64 * i + 4 * e, vals[i]);
              rows.push_back(i);
            end
            j.pool = mode == "sum" ? TbPoolSum : mode == "mean" ? TbPoolMean : TbPoolMax;
            j.order = TbOrderDeterministic;
            j.add_bag(rows);
            r = model.eval_bag(j, 0, d, 0, 1);
            got = r.acc[7];
          end
          default: begin
            tb_error($sformatf("unknown case: %s", line));
            continue;
          end
        endcase
        checked++;
        if (got !== expect_bits) tb_error($sformatf("model case '%s': got %h", line, got));
      end
      $fclose(fd);
      if (checked < 60) tb_error($sformatf("only %0d model cases read from %s", checked, path));
      tb_note($sformatf("%0d model cases checked", checked));
    endtask

    task start_block();
      wait_ready();
    endtask

    // one queue, FP32 rows, SUM in arrival order, both ports
    task test_smoke();
      mrb_tbl_desc d;
      logic [31:0] value;
      logic [31:0] beats0;
      logic [31:0] beats1;
      mrb_job j;
      start_block();
      u_host.expect_reg(u_host.RegId, 32'h4D52_4231);
      u_host.reg_write(u_host.RegIrqMask, 32'h1);
      make_table(0, TbFmtFp32, 64, 4096, 0, d);
      setup_queues(1);
      j = random_job(0, 0, d, 64, 12, TbPoolSum, TbOrderArrival, TbOutFp32);
      u_host.job(j);
      drain();
      check_completion_counts();
      repeat (4) @(posedge clk);
      if (irq_done !== 1'b1) tb_error("irq_done low after a job completed with the done interrupt enabled");
      u_host.read_counter(0, value);
      if (value != 64) tb_error($sformatf("bags dispatched counter %0d, 64 bags sent", value));
      u_host.read_counter(2, value);
      if (value != 1) tb_error($sformatf("jobs completed counter %0d after one job", value));
      u_host.read_counter(10, value);
      if (value != 32'(sink.beats)) tb_error($sformatf("stream beats counter %0d, sink took %0d", value, sink.beats));
      u_host.read_counter(3, beats0);
      u_host.read_counter(4, beats1);
      if (mem[0].beats_total == 0 || mem[1].beats_total == 0)
        tb_error($sformatf("read beats on ports: %0d and %0d, both ports must carry rows", mem[0].beats_total,
                           mem[1].beats_total));
      if (beats0 != 32'(mem[0].beats_total) || beats1 != 32'(mem[1].beats_total))
        tb_error($sformatf("beat counters %0d %0d, memory sent %0d %0d", beats0, beats1, mem[0].beats_total,
                           mem[1].beats_total));
      u_host.reg_read(u_host.RegDoneStatus, value);
      if (!value[0]) tb_error("DONE_STATUS bit 0 not set after a job");
      u_host.reg_write(u_host.RegDoneStatus, 32'h1);
      u_host.expect_reg(u_host.RegDoneStatus, 32'h0);
      repeat (4) @(posedge clk);
      if (irq_done !== 1'b0) tb_error("irq_done high after DONE_STATUS was cleared");
    endtask

    // register access rules and reset values
    task test_regs();
      logic [31:0] value;
      bit slverr;
      start_block();
      u_host.expect_reg(u_host.RegIrqMask, 0);
      u_host.expect_reg(u_host.RegIrqStatus, 0);
      u_host.expect_reg(u_host.RegEventStatus, 0);
      u_host.expect_reg(u_host.RegDoneStatus, 0);
      u_host.expect_reg(u_host.RegErrSummary, 0);
      for (int q = 0; q < 16; q += 5) begin
        u_host.expect_reg(u_host.queue_reg(q, u_host.QConfig), 0);
        u_host.expect_reg(u_host.queue_reg(q, u_host.QErrBag), 32'hffff_ffff);
      end
      for (int t = 0; t < 64; t += 21) begin
        u_host.expect_reg(u_host.table_reg(t, u_host.TVersion), 0);
        u_host.expect_reg(u_host.table_reg(t, u_host.TRetired), 0);
        u_host.expect_reg(u_host.table_reg(t, u_host.TShape), 0);
      end

      // accesses that must fail without effect
      u_host.apb_access(0, 16'h0ff0, 0, 0, value, slverr);
      if (!slverr || value != 0) tb_error($sformatf("unmapped read: PSLVERR %0d data 0x%0h", slverr, value));
      u_host.apb_access(1, u_host.RegId, 32'h1234, 4'hf, value, slverr);
      if (!slverr) tb_error("write to ID without PSLVERR");
      u_host.expect_reg(u_host.RegId, 32'h4D52_4231);
      u_host.apb_access(1, u_host.RegStageRows, 32'h55, 4'h1, value, slverr);
      if (!slverr) tb_error("partial-strobe write without PSLVERR");
      u_host.expect_reg(u_host.RegStageRows, 0);
      u_host.apb_access(1, u_host.RegLockCmd, 32'h300, 4'hf, value, slverr);
      if (!slverr) tb_error("LOCK_CMD op 3 without PSLVERR");
      u_host.apb_access(1, u_host.RegLockCmd, 32'h000, 4'hf, value, slverr);
      if (!slverr) tb_error("LOCK_CMD op 0 without PSLVERR");
      u_host.apb_access(1, u_host.queue_reg(2, u_host.QConsumer), 32'h7, 4'hf, value, slverr);
      if (!slverr) tb_error("write to CONSUMER without PSLVERR");

      // read-back
      u_host.reg_write(u_host.queue_reg(3, u_host.QRingSize), 15);
      u_host.expect_reg(u_host.queue_reg(3, u_host.QRingSize), 12, 32'hf);
      u_host.reg_write(u_host.queue_reg(3, u_host.QRingSize), 5);
      u_host.expect_reg(u_host.queue_reg(3, u_host.QRingSize), 5, 32'hf);
      u_host.reg_write(u_host.queue_reg(3, u_host.QRingBaseHi), 32'h0000_abcd);
      u_host.expect_reg(u_host.queue_reg(3, u_host.QRingBaseHi), 32'h0000_abcd, 32'hffff);
      u_host.reg_write(u_host.RegStageShape, 32'h0004_0080);
      u_host.expect_reg(u_host.RegStageShape, 32'h0004_0080, 32'h0007_03ff);
      u_host.reg_write(u_host.RegIrqMask, 32'h5);
      u_host.expect_reg(u_host.RegIrqMask, 32'h5, 32'h7);
      u_host.expect_reg(u_host.RegHwConfig, {8'd2, 8'd16, 8'd64, 8'd0});
    endtask

    // pausing one queue stops its dispatch and leaves the other running
    task test_pause();
      mrb_tbl_desc d;
      int at_pause;
      int later;
      start_block();
      make_table(0, TbFmtFp32, 128, 4096, 0, d);
      setup_queues(2);
      u_host.job(random_job(0, 0, d, 400, 16));
      u_host.job(random_job(1, 0, d, 400, 16));
      repeat (3000) @(posedge clk);
      u_host.queue_pause(0, 1);
      repeat (20000) @(posedge clk);
      at_pause = sb.pending[0].size() == 0 ? -1 : sb.pending[0][0].next_bag;
      repeat (20000) @(posedge clk);
      later = sb.pending[0].size() == 0 ? -1 : sb.pending[0][0].next_bag;
      if (at_pause < 0) tb_error("paused queue finished its job of 400 bags");
      else if (later != at_pause)
        tb_error($sformatf("paused queue output bags %0d to %0d long after the pause", at_pause, later - 1));
      if (sb.pending[1].size() != 0 && sb.pending[1][0].next_bag == 0)
        tb_error("queue 1 made no progress while queue 0 was paused");
      u_host.queue_pause(0, 0);
      drain();
      check_completion_counts();
    endtask

    // every legal dimension in FP32, BF16 and FP16
    task test_dims();
      mrb_tbl_desc d[64];
      start_block();
      setup_queues(16);
      for (int fmt = TbFmtFp32; fmt <= TbFmtFp16; fmt++) begin
        for (int i = 0; i < 64; i++) begin
          make_table(i, fmt, 8 * (i + 1), 512, 1, d[i]);
          u_host.job(random_job(i % 16, i, d[i], 3, 5, -1, TbOrderDeterministic, (i + fmt) % 3));
        end
        drain();
      end
      check_completion_counts();
    endtask

    // sixteen queues at once on mixed formats
    task test_queues16();
      mrb_tbl_desc d[16];
      start_block();
      setup_queues(16, 3);
      for (int q = 0; q < 16; q++) make_table(q, q % 5, 8 * urand_range(1, 32), 2048, 0, d[q]);
      for (int round = 0; round < 4; round++)
        for (int q = 0; q < 16; q++) u_host.job(random_job(q, q, d[q], urand_range(1, 20), 10));
      drain();
      check_completion_counts();
    endtask

    // empty bags and bags of one row in every mode
    task test_empty_bags();
      mrb_tbl_desc d;
      start_block();
      make_table(1, TbFmtBf16, 32, 256, 0, d);
      setup_queues(4);
      for (int pool = 0; pool < 4; pool++)
        for (int order = 0; order < 2; order++) begin
          mrb_job j = new();
          longint none[$];
          j.queue = pool;
          j.table_id = 1;
          j.pool = pool;
          j.order = order;
          j.out_fmt = urand_range(0, 2);
          j.oor = TbOorSkip;
          j.tag = $urandom;
          for (int b = 0; b < 12; b++) begin
            case (b % 4)
              0: j.add_bag(none);
              1: j.add_bag({longint'($urandom % 256)}, {random_weight()});
              2: j.add_bag({-1, 256});
              default: j.add_bag({longint'($urandom % 256)}, {random_weight()});
            endcase
          end
          u_host.job(j);
        end
      drain();
      check_completion_counts();
    endtask

    task test_single_rows();
      mrb_tbl_desc d[5];
      start_block();
      setup_queues(5);
      for (int fmt = 0; fmt < 5; fmt++) begin
        make_table(fmt, fmt, 64, 1024, 1, d[fmt]);
        u_host.job(random_job(fmt, fmt, d[fmt], 40, 1));
      end
      drain();
      check_completion_counts();
    endtask

    // one row repeated 65,535 times
    task test_big_bag();
      mrb_tbl_desc d;
      // 65,535 index words per bag make this the longest run of the list
      max_cycles = 6_000_000;
      start_block();
      make_table(2, TbFmtFp32, 16, 64, 0, d);
      setup_queues(3);
      for (int q = 0; q < 3; q++) begin
        mrb_job j = new();
        longint rows[$];
        longint row = $urandom % 64;
        j.queue = q;
        j.table_id = 2;
        j.pool = q == 0 ? TbPoolSum : q == 1 ? TbPoolMean : TbPoolMax;
        j.order = q == 2 ? TbOrderArrival : TbOrderDeterministic;
        j.tag = $urandom;
        for (int i = 0; i < 65535; i++) rows.push_back(row);
        j.add_bag(rows);
        j.add_bag({row});
        u_host.job(j);
      end
      drain(5_000_000);
      tb_note($sformatf("bags of 65,535 rows done after %0d cycles", cycle));
      check_completion_counts();
    endtask

    task test_backpressure();
      mrb_tbl_desc d;
      start_block();
      make_table(3, TbFmtFp32, 256, 2048, 0, d);
      setup_queues(4);
      sink.mode = mrb_stream_sink::ReadyBursty;
      sink.burst_max = 200;
      for (int q = 0; q < 4; q++) u_host.job(random_job(q, 3, d, 30, 6));
      repeat (20000) @(posedge clk);
      sink.mode = mrb_stream_sink::ReadyRandom;
      sink.ready_pct = 10;
      for (int q = 0; q < 4; q++) u_host.job(random_job(q, 3, d, 20, 6));
      drain(2_000_000);
      check_completion_counts();
    endtask

    // SLVERR or DECERR on one beat inside a row burst
    task test_row_error(bit [1:0] resp);
      mrb_tbl_desc d;
      mrb_job j;
      mrb_job other;
      longint bad_row = 77;
      start_block();
      make_table(4, TbFmtFp32, 64, 512, 0, d, 0);
      setup_queues(2);
      store.add_error(d.row_addr(bad_row) + 128, 64, resp);
      j = new();
      j.queue = 0;
      j.table_id = 4;
      j.order = TbOrderDeterministic;
      j.tag = 32'h5eed_0001;
      for (int b = 0; b < 10; b++) begin
        longint rows[$];
        for (int i = 0; i < 5; i++) rows.push_back(longint'($urandom % 500));
        if (b == 3 || b == 7) rows[2] = bad_row;
        else foreach (rows[i]) if (rows[i] == bad_row) rows[i] = bad_row + 1;
        j.add_bag(rows);
      end
      u_host.job(j);
      other = random_job(1, 4, d, 10, 5);
      foreach (other.indices[i]) if (other.indices[i] == bad_row) other.indices[i] = bad_row + 1;
      u_host.job(other);
      repeat (urand_range(100, 600)) @(posedge clk);
      begin
        longint version;
        u_host.tbl_load(4, d, version);
      end
      drain();
      expect_error_regs(0, CodeRowRead, 3, j.tag);
      u_host.expect_reg(u_host.RegErrSummary, 32'h1, 32'hffff);
      if (!irq_error) begin
        u_host.reg_write(u_host.RegIrqMask, 32'h2);
        repeat (4) @(posedge clk);
        if (!irq_error) tb_error("irq_error low with ERR_STATUS set and unmasked");
      end
      u_host.clear_error(0);
      repeat (4) @(posedge clk);
      u_host.expect_reg(u_host.RegErrSummary, 32'h0, 32'hffff);
      if (irq_error) tb_error("irq_error still high after ERR_STATUS clear");
      check_completion_counts();
    endtask

    // out-of-range indices under one policy
    task test_oor(int policy);
      mrb_tbl_desc d;
      mrb_job jobs[4];
      start_block();
      make_table(5, TbFmtBf16, 48, 300, 0, d);
      setup_queues(4);
      for (int q = 0; q < 4; q++) begin
        mrb_job j = new();
        j.queue = q;
        j.table_id = 5;
        j.pool = q;
        j.order = q % 2;
        j.oor = policy;
        j.idx64 = q >= 2;
        j.tag = $urandom;
        for (int b = 0; b < 16; b++) begin
          longint rows[$];
          bit [31:0] wts[$];
          int n = urand_range(1, 6);
          for (int i = 0; i < n; i++) begin
            longint row = $urandom % 300;
            if ((b == 9 && i == n - 1) || (policy != TbOorAbort && chance(15)))
              case ($urandom % 4)
                0: row = -1;
                1: row = 300;
                2: row = j.idx64 ? 64'h0000_0001_0000_0000 : 64'(32'h7fff_ffff);
                default: row = j.idx64 ? 64'h8000_0000_0000_0000 : -32'sd2;
              endcase
            rows.push_back(row);
            wts.push_back(random_weight());
          end
          j.add_bag(rows, wts);
        end
        jobs[q] = j;
        u_host.job(j);
      end
      drain();
      if (policy == TbOorAbort) for (int q = 0; q < 4; q++) expect_error_regs(q, CodeIndexRange, 9, jobs[q].tag);
      check_completion_counts();
    endtask

    // quantized rows in every mode
    task test_quant();
      mrb_tbl_desc d[4];
      start_block();
      setup_queues(8);
      make_table(8, TbFmtInt8, 128, 1000, 0, d[0]);
      make_table(9, TbFmtInt4, 128, 1000, 0, d[1]);
      make_table(10, TbFmtInt8, 8, 1000, 0, d[2]);
      make_table(11, TbFmtInt4, 512, 1000, 0, d[3]);
      for (int q = 0; q < 8; q++) u_host.job(random_job(q, 8 + q % 4, d[q%4], 12, 8, q / 2));
      drain();
      check_completion_counts();
    endtask

    // reset in mid-traffic, then a doorbell in the first working cycle
    task test_reset_mid();
      mrb_tbl_desc d;
      mrb_job j;
      longint version;
      logic [31:0] value;
      start_block();
      make_table(6, TbFmtFp32, 128, 4096, 0, d);
      setup_queues(4);
      for (int q = 0; q < 4; q++) u_host.job(random_job(q, 6, d, 200, 16));
      repeat (urand_range(1500, 4000)) @(posedge clk);
      begin
        longint unsigned start = cycle;
        while (mem[0].outstanding + mem[1].outstanding == 0 && cycle - start < 10_000) @(posedge clk);
      end
      if (mem[0].outstanding + mem[1].outstanding == 0) tb_error("no read outstanding to cut with the reset");
      apply_reset(urand_range(1, 30));
      sink.mode = mrb_stream_sink::ReadyRandom;

      // descriptor placed before the block works, doorbell first
      u_host.ring_log2[0] = 4;
      u_host.ring_base[0] = u_host.alloc(128 * 16 + 128, 128) & ~64'h7f;
      u_host.heap += 4096;
      j = random_job(0, 6, d, 20, 8);

      // The table is loaded after the doorbell but before the queue is enabled, so every bag is
      // dispatched on d and the output is sized for it rather than for the empty table of now.
      if (u_host.train) u_host.place_output(j, d);
      u_host.job_place(j, 0);
      j.doorbell_cycle = cycle;
      sb.expect_job(j);
      u_host.producer[0] = 1;
      wait_ready();
      u_host.reg_write(u_host.queue_reg(0, u_host.QDoorbell), 32'h1, 1);
      u_host.expect_reg(u_host.table_reg(6, u_host.TVersion), 0);
      u_host.expect_reg(u_host.queue_reg(0, u_host.QConsumer), 0);
      u_host.expect_reg(u_host.queue_reg(0, u_host.QCplCount), 0);
      u_host.expect_reg(u_host.RegIrqStatus, 0);
      u_host.tbl_load(6, d, version);
      j.min_version = version;
      u_host.reg_write(u_host.queue_reg(0, u_host.QRingBaseLo), u_host.ring_base[0][31:0]);
      u_host.reg_write(u_host.queue_reg(0, u_host.QRingBaseHi), {16'h0, u_host.ring_base[0][47:32]});
      u_host.reg_write(u_host.queue_reg(0, u_host.QRingSize), 4);
      u_host.reg_write(u_host.queue_reg(0, u_host.QConfig), 32'h101);
      drain();
      check_completion_counts();
      u_host.reg_read(u_host.queue_reg(0, u_host.QConsumer), value);
      if (value[15:0] != 1) tb_error($sformatf("CONSUMER %0d after one job", value[15:0]));
    endtask

    // register read as the first access after reset
    task test_reset_first();
      logic [31:0] value;
      for (int round = 0; round < 3; round++) begin
        if (round > 0) apply_reset(urand_range(1, 10));
        wait_ready();
        u_host.reg_read(u_host.RegId, value, 1);
        if (value != 32'h4D52_4231) tb_error($sformatf("ID reads 0x%0h in the first cycle after reset", value));
        u_host.expect_reg(u_host.RegHwConfig, {8'd2, 8'd16, 8'd64, 8'd0});
        begin
          mrb_tbl_desc d;
          make_table(round, TbFmtFp16, 64, 128, 0, d);
          setup_queues(1);
          u_host.job(random_job(0, round, d, 8, 4));
          drain();
        end
      end
    endtask

    // a register write held across a reset in mid-traffic, then an access in the first working cycle
    task test_reset_apb();
      logic [15:0] held_addr[3];
      logic [31:0] held_data[3];
      logic [15:0] first_addr[3];
      logic [31:0] value;
      mrb_tbl_desc d;
      start_block();
      held_addr = '{u_host.RegIrqMask, u_host.queue_reg(0, u_host.QConfig), u_host.RegCommit};
      held_data = '{32'h7, 32'h101, 32'd6};
      first_addr = '{u_host.RegIrqMask, u_host.queue_reg(0, u_host.QConfig), u_host.table_reg(6, u_host.TVersion)};
      for (int round = 0; round < 3; round++) begin
        longint unsigned start;
        make_table(6, TbFmtFp32, 64, 4096, 0, d);
        setup_queues(4);
        for (int q = 0; q < 4; q++) u_host.job(random_job(q, 6, d, 100, 12));
        repeat (urand_range(500, 3000)) @(posedge clk);
        start = cycle;
        while (mem[0].outstanding + mem[1].outstanding == 0 && cycle - start < 10_000) @(posedge clk);
        if (mem[0].outstanding + mem[1].outstanding == 0)
          tb_error($sformatf("round %0d: no read outstanding to cut with the reset", round));

        apply_reset(urand_range(4, 24));
        u_host.write_in_reset(held_addr[round], held_data[round]);
        repeat (2) @(posedge clk);
        u_host.reg_read(first_addr[round], value, 1);
        if (value != 0)
          tb_error($sformatf("round %0d: register 0x%0h reads 0x%0h after a write of 0x%0h held in reset", round,
                             first_addr[round], value, held_data[round]));
        u_host.expect_reg(u_host.RegIrqMask, 0);
        u_host.expect_reg(u_host.queue_reg(0, u_host.QConfig), 0);
        u_host.expect_reg(u_host.table_reg(6, u_host.TVersion), 0);
        u_host.expect_reg(u_host.RegEventStatus, 0);
      end

      // the block works normally after the last reset
      make_table(6, TbFmtFp32, 64, 4096, 0, d);
      setup_queues(4);
      for (int q = 0; q < 4; q++) u_host.job(random_job(q, 6, d, 30, 12));
      drain();
      check_completion_counts();
    endtask

    // commits while jobs of the same table are running
    task test_commit_running();
      mrb_tbl_desc d;
      mrb_tbl_desc other;
      logic [31:0] retired;
      logic [31:0] version_reg;
      start_block();
      make_table(7, TbFmtFp32, 32, 1024, 0, d);
      make_table(12, TbFmtBf16, 64, 1024, 0, other);
      setup_queues(6);
      fork
        begin
          for (int round = 0; round < 6; round++) begin
            for (int q = 0; q < 4; q++) u_host.job(random_job(q, 7, d, urand_range(10, 40), 12));
            u_host.job(random_job(4 + round % 2, 12, other, 20, 8));
            repeat (urand_range(200, 1500)) @(posedge clk);
          end
        end
        begin
          for (int round = 0; round < 8; round++) begin
            mrb_tbl_desc next = d.copy();
            longint version;
            repeat (urand_range(300, 2000)) @(posedge clk);
            next.base = table_heap + 64 * urand_range(0, 63);
            next.fmt = round % 2 == 0 ? TbFmtBf16 : TbFmtFp32;
            next.stride = min_stride(next.fmt, next.dim);
            table_heap = (next.base + next.rows * longint'(next.stride) + 4095) & ~64'hfff;
            void'(store.add_region(next.base, next.rows, next.stride, next.dim, next.fmt, 0, {$urandom, $urandom}));
            u_host.tbl_load(7, next, version);
          end
        end
      join
      drain();
      check_completion_counts();
      u_host.reg_read(u_host.table_reg(7, u_host.TRetired), retired);
      u_host.reg_read(u_host.table_reg(7, u_host.TVersion), version_reg);
      if (retired != version_reg)
        tb_error($sformatf("table 7 RETIRED %0d with VERSION %0d and no bag in flight", retired, version_reg));
      tb_note($sformatf("worst commit acknowledge %0d cycles", u_host.commit_worst));
    endtask

    // row patches while jobs read the row
    task test_patch_running();
      mrb_tbl_desc d;
      longint hot = 5;
      start_block();
      make_table(13, TbFmtFp32, 64, 2048, 0, d);
      setup_queues(4);
      fork
        begin
          for (int round = 0; round < 8; round++) begin
            for (int q = 0; q < 4; q++) begin
              mrb_job j = random_job(q, 13, d, 16, 6);
              // the hot row once in every bag keeps each bag at old or new
              for (int b = 0; b < j.num_bags(); b++) begin
                for (longint unsigned k = j.offsets[b]; k < j.offsets[b+1]; k++)
                  if (j.indices[k] == hot) j.indices[k] = hot + 1;
                if (j.offsets[b+1] > j.offsets[b]) j.indices[j.offsets[b]] = hot;
              end
              u_host.job(j);
            end
            repeat (urand_range(300, 1200)) @(posedge clk);
          end
        end
        begin
          bit [7:0] data[];
          repeat (1500) @(posedge clk);
          data = new[row_size(d.fmt, d.dim)];
          foreach (data[i]) data[i] = (i % 4 == 3) ? 8'h40 : 8'($urandom);
          u_host.row_patch(13, hot, data);
        end
      join
      drain();
      check_completion_counts();
    endtask

    // random mix
    task test_random();
      mrb_tbl_desc d[8];
      start_block();
      setup_queues(8, urand_range(1, 5));
      for (int t = 0; t < 8; t++) make_table(t, urand_range(0, 4), 8 * urand_range(1, 64), urand_range(1, 5000), 0, d[t]);
      sink.mode = mrb_stream_sink::ReadyBursty;
      for (int p = 0; p < 2; p++) begin
        mem[p].latency = urand_range(20, 600);
        mem[p].arready_pct = urand_range(30, 100);
        mem[p].rgap_pct = urand_range(0, 40);
      end
      for (int i = 0; i < 24; i++) begin
        int t = urand_range(0, 7);
        u_host.job(random_job(urand_range(0, 7), t, d[t], urand_range(0, 30), urand_range(0, 20)));
      end
      drain(3_000_000);
      check_completion_counts();
    endtask

    // vectors for the independent NumPy check
    task test_numpy_dump();
      mrb_tbl_desc d[5];
      string path = dump_path("numpy_dump");
      start_block();
      setup_queues(5);
      sb.dumping = 1;
      for (int fmt = 0; fmt < 5; fmt++) begin
        make_table(fmt, fmt, 8 * urand_range(1, 40), 600, 1, d[fmt]);
        for (int r = 0; r < 3; r++) u_host.job(random_job(fmt, fmt, d[fmt], 12, 6, -1, TbOrderDeterministic));
      end
      drain();
      check_completion_counts();
      write_dump(path);
    endtask

    // model results in the dump format, so the NumPy check can judge the model itself
    task test_model_dump();
      string path = dump_path("model_dump");
      for (int t = 0; t < 15; t++) begin
        mrb_tbl_desc d = new();
        mrb_job j;
        d.fmt = t % 5;
        d.dim = 8 * urand_range(1, 64);
        d.rows = 300;
        d.stride = min_stride(d.fmt, d.dim);
        d.base = table_heap;
        table_heap += 64'h10_0000;
        void'(store.add_region(d.base, d.rows, d.stride, d.dim, d.fmt, t < 10 ? 1 : 0, {$urandom, $urandom}));
        model.versions[t].push_back(d);
        j = random_job(t % 16, t, d, 24, 9, -1, TbOrderDeterministic);
        j.oor = t % 2 == 0 ? TbOorZero : TbOorSkip;
        foreach (j.indices[i]) if (chance(10)) j.indices[i] = chance(50) ? -1 : 300;
        j.min_version = 1;
        j.first_version = 1;
        for (int b = 0; b < j.num_bags(); b++) begin
          mrb_bag_result r = model.eval_bag(j, b, d, 0, 1);
          mrb_packet p = new();
          int w = out_bytes(j.out_fmt);
          bit [511:0] beat = '0;
          for (int i = 0; i < d.dim; i++) begin
            bit [31:0] v = r.count == 0 ? 32'h0 : out_convert(r.acc[i], j.out_fmt);
            for (int k = 0; k < w; k++) beat[8*((i*w+k)%64)+:8] = v[8*k+:8];
            if ((i * w + w) % 64 == 0 || i == d.dim - 1) begin
              p.data.push_back(beat);
              p.keep.push_back('1);
              beat = '0;
            end
          end
          p.user = 24'(b) << 2;
          sb.dump_packets.push_back(p);
          sb.dump_jobs.push_back(j);
        end
      end
      write_dump(path);
    endtask

    task write_dump(string path);
      int fd = $fopen(path, "w");
      if (fd == 0) begin
        tb_error($sformatf("cannot write %s", path));
        return;
      end
      foreach (sb.dump_packets[n]) begin
        mrb_packet p = sb.dump_packets[n];
        mrb_job j = sb.dump_jobs[n];
        int b = p.bag();
        mrb_tbl_desc d = model.versions[j.table_id][j.first_version < 0 ? j.min_version : j.first_version];
        $fwrite(fd, "bag %0d %0d %0d %0d %0d %0d\n", d.fmt, d.dim, j.pool, j.out_fmt, j.oor, j.bag_rows(b));
        for (longint unsigned k = j.offsets[b]; k < j.offsets[b+1]; k++) begin
          longint idx = j.indices[k];
          if (idx < 0 || longint'(idx) >= longint'(d.rows)) begin
            if (j.oor == TbOorZero) $fwrite(fd, "zero %08h\n", j.weights[k]);
          end else begin
            bit [7:0] bytes[];
            model.row_bytes_of(d, idx, 0, bytes);
            $fwrite(fd, "row %08h ", j.weights[k]);
            foreach (bytes[i]) $fwrite(fd, "%02h", bytes[i]);
            $fwrite(fd, "\n");
          end
        end
        $fwrite(fd, "out ");
        for (int i = 0; i < d.dim * out_bytes(j.out_fmt); i++) $fwrite(fd, "%02h", p.byte_at(i));
        $fwrite(fd, "\n");
      end
      $fclose(fd);
      tb_note($sformatf("%0d vectors written to %s", sb.dump_packets.size(), path));
      if (sb.dump_packets.size() == 0) tb_error("no vectors to dump");
      else if ($system($sformatf("python3 dv/py/check_numpy.py %s", path)) != 0)
        tb_error($sformatf("NumPy check failed on %s", path));
    endtask

    function string dump_path(string name);
      string path = $sformatf("build/dv/%s_%0d.txt", name, seed);
      void'($value$plusargs("DUMP=%s", path));
      void'($system("mkdir -p build/dv"));
      return path;
    endfunction

    // read-beat slots used per port, BF16 dim 128, P = 32, 4M rows, 16 queues
    task test_perf_bf16(input int order);
      measure_read_slots(TbFmtBf16, 128, order, order == TbOrderArrival ? 0.90 : 0.75);
    endtask

    // error responses on descriptor, offset, index and weight reads
    task test_aux_error(int code);
      mrb_tbl_desc d;
      mrb_job j;
      mrb_job after;
      start_block();
      make_table(14, TbFmtFp16, 32, 1000, 0, d);
      setup_queues(1);
      j = random_job(0, 14, d, 60, 6, code == CodeWeightRead ? TbPoolWsum : -1);
      j.off64 = 0;
      j.idx64 = 0;
      u_host.job_place(j);
      j.aux_code = code;
      case (code)
        CodeDescRead: begin
          j.desc_error = 1;
          store.add_error(j.desc_addr & ~64'h3f, 64, AxiRespSlvErr);
        end
        CodeOffsetRead: begin
          // bags that need an offset in the failing beat cannot form
          longint unsigned beat = (j.off_addr + 4 * 40) & ~64'h3f;
          int first_entry = int'((beat - j.off_addr) / 4);
          store.add_error(beat, 64, AxiRespDecErr);
          j.aux_lo = 0;
          j.aux_hi = first_entry > 0 ? first_entry - 1 : 0;
        end
        default: begin
          longint unsigned base = code == CodeIndexRead ? j.idx_addr : j.wgt_addr;
          int hit = 30;
          longint unsigned beat;
          int first_bag = 0;
          while (hit < j.num_bags() - 1 && j.offsets[hit+1] == j.offsets[hit]) hit++;
          beat = (base + 4 * j.offsets[hit]) & ~64'h3f;
          while (j.offsets[first_bag+1] * 4 + base <= beat) first_bag++;
          store.add_error(beat, 64, AxiRespSlvErr);
          j.aux_lo = 0;
          j.aux_hi = first_bag;
        end
      endcase
      j.min_version = model.acked[j.table_id];
      j.doorbell_cycle = cycle;
      sb.expect_job(j);
      u_host.producer[0]++;
      u_host.reg_write(u_host.queue_reg(0, u_host.QDoorbell), 32'(u_host.producer[0]));

      // the queue goes on with the next job
      after = random_job(0, 14, d, 10, 6);
      u_host.job(after);
      drain();
      check_completion_counts();
    endtask

    task run_test(string name);
      case (name)
        "model_selftest": test_model_selftest();
        "smoke": test_smoke();
        "regs": test_regs();
        "pause": test_pause();
        "dims": test_dims();
        "queues16": test_queues16();
        "empty_bags": test_empty_bags();
        "single_rows": test_single_rows();
        "big_bag": test_big_bag();
        "backpressure": test_backpressure();
        "row_slverr": test_row_error(AxiRespSlvErr);
        "row_decerr": test_row_error(AxiRespDecErr);
        "oor_zero": test_oor(TbOorZero);
        "oor_skip": test_oor(TbOorSkip);
        "oor_abort": test_oor(TbOorAbort);
        "quant": test_quant();
        "reset_mid": test_reset_mid();
        "reset_first": test_reset_first();
        "reset_apb": test_reset_apb();
        "commit_running": test_commit_running();
        "commit_next_bag": test_commit_next_bag();
        "patch_running": test_patch_running();
        "random": test_random();
        "numpy_dump": test_numpy_dump();
        "desc_error": test_aux_error(CodeDescRead);
        "offset_error": test_aux_error(CodeOffsetRead);
        "index_error": test_aux_error(CodeIndexRead);
        "weight_error": test_aux_error(CodeWeightRead);
        "model_dump": test_model_dump();
        "perf_arrival_bf16": test_perf_bf16(TbOrderArrival);
        "perf_determ_bf16": test_perf_bf16(TbOrderDeterministic);
        "perf_int8": test_perf_int8();
        "perf_int4": test_perf_int4();
        "commit_load": test_commit_load();
        "sched_priority": test_sched_priority();
        "sched_weights": test_sched_weights();
        "sched_change": test_sched_change();
        "commit_mshr": test_commit_mshr();
        "patch_evict": test_patch_evict();
        "repeat_row": test_repeat_row();
        "special_values": test_special_values();
        "slverr_commit": test_slverr_commit();
        "job_stream": test_job_stream();
        "lone_bag": test_lone_bag();
        "max_zero": test_max_zero();
        "fold_lone": test_fold_lone();
        "mean_copies": test_mean_copies();
        "slot_reuse": test_slot_reuse();
        "window_split_row": test_window_split_row();
        default: begin
          bit known;
          run_ctrl_test(name, known);
          if (!known) run_bad_test(name, known);
          if (!known) run_lockslots_test(name, known);
          if (!known) run_lockmix_test(name, known);
          if (!known) run_lockend_test(name, known);
          if (!known) tb_error($sformatf("unknown test %s", name));
        end
      endcase
    endtask

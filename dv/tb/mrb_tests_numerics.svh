    // element columns of the special rows
    localparam int ColMixed = 0;
    localparam int ColPairs = 1;
    localparam int ColNegNan = 2;
    localparam int ColPayloadNan = 3;
    localparam int ColSignalNan = 4;
    localparam int ColInfinities = 5;
    localparam int ColNegZero = 6;
    localparam int ColSubnormal = 7;

    // rows 0 to 3 hold overflowing sums, NaNs that are not canonical, infinities, -0.0 and a subnormal
    function bit [31:0] special_element(int row, int col, bit [31:0] ordinary);
      case (col)
        ColMixed: return row == 1 ? 32'hff00_0000 : row < 3 ? 32'h7f00_0000 : ordinary;
        ColPairs: return row < 2 ? 32'h7f00_0000 : 32'hff00_0000;
        ColNegNan: return row == 0 ? 32'hffc0_0000 : ordinary;
        ColPayloadNan: return row == 0 ? 32'h7fc0_0001 : ordinary;
        ColSignalNan: return row == 0 ? 32'h7f80_0001 : ordinary;
        ColInfinities: return row == 0 ? 32'h7f80_0000 : row == 1 ? 32'hff80_0000 : ordinary;
        ColNegZero: return row == 0 ? 32'h8000_0000 : ordinary;
        ColSubnormal: return row == 0 ? 32'h0000_0001 : ordinary;
        default: return ordinary;
      endcase
    endfunction

    // lone rows and short bags of special values under every mode and order
    task test_special_values();
      mrb_tbl_desc d;
      int queue = 0;
      longint bags[$][$];
      bags.push_back({0});
      bags.push_back({1});
      bags.push_back({0, 1, 2});
      bags.push_back({2, 0, 1});
      bags.push_back({0, 1, 2, 3});
      bags.push_back({2, 3, 0, 1});
      bags.push_back({3, 5});
      start_block();
      make_table(4, TbFmtFp32, 16, 64, 0, d);
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < d.dim; col++) begin
          longint unsigned addr = d.row_addr(row) + 4 * col;
          store.write32(addr, special_element(row, col, store.read32(addr)));
        end
      end
      setup_queues(10);
      for (int pool = TbPoolSum; pool <= TbPoolWsum; pool++) begin
        for (int order = TbOrderArrival; order <= TbOrderDeterministic; order++) begin
          mrb_job j = new();
          j.queue = queue++;
          j.table_id = 4;
          j.pool = pool;
          j.order = order;
          j.out_fmt = TbOutFp32;
          j.tag = $urandom;
          foreach (bags[b]) j.add_bag(bags[b], {32'h3fc0_0000, 32'hbf00_0000, 32'h4000_0000, 32'h3f80_0000});
          u_host.job(j);
        end
      end

      // the narrow formats turn every NaN into their own quiet NaN
      for (int fmt = TbOutBf16; fmt <= TbOutFp16; fmt++) begin
        mrb_job j = new();
        j.queue = queue++;
        j.table_id = 4;
        j.pool = TbPoolSum;
        j.order = TbOrderDeterministic;
        j.out_fmt = fmt;
        j.tag = $urandom;
        foreach (bags[b]) j.add_bag(bags[b]);
        u_host.job(j);
      end
      drain();
      check_completion_counts();
      if (sb.vectors_checked != 10 * bags.size())
        tb_error($sformatf("%0d vectors checked, %0d expected", sb.vectors_checked, 10 * bags.size()));
    endtask

    // every element of an FP32 row set to one value, or made negative
    function void fill_row(mrb_tbl_desc d, longint row, bit [31:0] value);
      for (int col = 0; col < d.dim; col++) store.write32(d.row_addr(row) + 4 * col, value);
    endfunction

    function void negate_rows(mrb_tbl_desc d, longint first, longint count);
      for (longint row = first; row < first + count; row++)
        for (int col = 0; col < d.dim; col++) begin
          longint unsigned addr = d.row_addr(row) + 4 * col;
          store.write32(addr, store.read32(addr) | 32'h8000_0000);
        end
    endfunction

    function mrb_job lookup_job(int q, int t, int pool, int order, int oor, int out_fmt);
      mrb_job j = new();
      j.queue = q;
      j.table_id = t;
      j.pool = pool;
      j.order = order;
      j.oor = oor;
      j.out_fmt = out_fmt;
      j.idx64 = $urandom % 2;
      j.off64 = $urandom % 2;
      j.tag = $urandom;
      return j;
    endfunction

    task expect_vectors(int count);
      if (sb.vectors_checked != count)
        tb_error($sformatf("%0d vectors checked, %0d expected", sb.vectors_checked, count));
    endtask

    // the model's own result for one bag, as a check of its reading of the rule
    task expect_model_bag(mrb_job j, int b, mrb_tbl_desc d, bit [31:0] value);
      mrb_bag_result r = model.eval_bag(j, b, d, 0, 1);
      foreach (r.acc[i])
        if (r.acc[i] != value) begin
          tb_error($sformatf("model: bag %0d element %0d is 0x%0h, 0x%0h expected", b, i, r.acc[i], value));
          return;
        end
    endtask

    // MAX under the zero policy, where a zero row must win over negative rows
    task test_max_zero();
      localparam longint Rows = 64;
      mrb_tbl_desc d[2];
      longint bags[$][$];
      longint none[$];
      longint run[$];
      int jobs = 0;
      start_block();
      make_table(2, TbFmtFp32, 16, Rows, 0, d[0]);
      make_table(3, TbFmtFp32, 128, Rows, 0, d[1]);
      foreach (d[t]) begin
        negate_rows(d[t], 0, 32);
        fill_row(d[t], 7, 32'hc040_0000);
        fill_row(d[t], 8, 32'h8000_0000);
      end

      bags.push_back(none);
      bags.push_back({-1, 7});
      bags.push_back({7, -1});
      bags.push_back({0, 1, 2});
      bags.push_back({-1});
      bags.push_back({Rows, 100});
      bags.push_back({8, -1});
      bags.push_back({8});
      bags.push_back({1, 2, 3, -1, 4, 5});
      for (int i = 0; i < 24; i++) run.push_back(longint'(i % 16 + 16));
      bags.push_back(run);
      run.push_back(-1);
      bags.push_back(run);
      bags.push_back({-1, 8, 8});

      setup_queues(4);
      foreach (d[t])
        for (int order = TbOrderArrival; order <= TbOrderDeterministic; order++) begin
          mrb_job j = lookup_job(jobs, 2 + t, TbPoolMax, order, TbOorZero, TbOutFp32);
          foreach (bags[b]) j.add_bag(bags[b]);
          expect_model_bag(j, 1, d[t], 32'h0);
          expect_model_bag(j, 6, d[t], 32'h0);
          expect_model_bag(j, 7, d[t], 32'h8000_0000);
          u_host.job(j);
          jobs++;
        end
      drain();
      check_completion_counts();
      expect_vectors(jobs * bags.size());
    endtask

    // bags of one row, of -0.0 rows and of zero rows, which leave the fold as a lone word or with the zero-row rule
    task test_fold_lone();
      localparam longint Rows = 64;
      mrb_tbl_desc d[2];
      longint bags[$][$];
      longint none[$];
      longint run[$];
      longint zeros[$];
      int jobs = 0;
      start_block();
      make_table(4, TbFmtFp32, 8, Rows, 0, d[0]);
      make_table(5, TbFmtFp32, 128, Rows, 0, d[1]);
      foreach (d[t]) begin
        negate_rows(d[t], 2, 30);
        fill_row(d[t], 0, 32'hc000_0000);
        fill_row(d[t], 1, 32'h8000_0000);
      end

      bags.push_back({0});
      bags.push_back({1});
      bags.push_back({-1});
      bags.push_back({1, -1});
      bags.push_back({-1, 1});
      bags.push_back({0, -1});
      bags.push_back({-1, Rows, -1});
      bags.push_back(none);
      bags.push_back({2});
      for (int i = 0; i < 20; i++) run.push_back(longint'(i + 2));
      run.push_back(-1);
      bags.push_back(run);
      for (int i = 0; i < 8; i++) zeros.push_back(1);
      bags.push_back(zeros);
      zeros.push_back(-1);
      bags.push_back(zeros);

      setup_queues(16);
      foreach (d[t])
        for (int pool = TbPoolSum; pool <= TbPoolWsum; pool++)
          for (int order = TbOrderArrival; order <= TbOrderDeterministic; order++) begin
            mrb_job j = lookup_job(jobs, 4 + t, pool, order, TbOorZero, TbOutFp32);
            foreach (bags[b]) begin
              bit [31:0] wts[$];
              for (int i = 0; i < bags[b].size(); i++) wts.push_back(i % 2 ? 32'hbf00_0000 : 32'h3fc0_0000);
              j.add_bag(bags[b], wts);
            end
            if (pool == TbPoolMax) expect_model_bag(j, 0, d[t], 32'hc000_0000);
            expect_model_bag(j, 3, d[t], 32'h0);
            u_host.job(j);
            jobs++;
          end
      drain();
      check_completion_counts();
      expect_vectors(jobs * bags.size());
    endtask

    // MEAN bags long enough to fill every copy of their accumulator, with zero rows and empty bags among them
    task test_mean_copies();
      mrb_tbl_desc d[3];
      int jobs = 0;
      int bags = 0;
      start_block();
      make_table(6, TbFmtBf16, 128, 4096, 0, d[0]);
      make_table(7, TbFmtFp32, 64, 4096, 0, d[1]);
      make_table(8, TbFmtFp16, 256, 4096, 0, d[2]);
      setup_queues(1);
      for (int round = 0; round < 2; round++)
        foreach (d[t]) begin
          mrb_job j = lookup_job(0, 6 + t, TbPoolMean, TbOrderArrival, TbOorZero, urand_range(0, 2));
          for (int b = 0; b < 16; b++) begin
            longint rows[$];
            int n = b % 8 == 5 ? 0 : urand_range(8, 48);
            longint hot = longint'($urandom % 4096);
            for (int i = 0; i < n; i++)
              rows.push_back(chance(5) ? -1 : chance(30) ? hot : longint'($urandom % 4096));
            j.add_bag(rows);
          end
          u_host.job(j);
          jobs++;
          bags += j.num_bags();
        end
      drain();
      check_completion_counts();
      expect_vectors(bags);
    endtask

    // deterministic bags in accumulator slots just left by arrival bags with every copy written, and the reverse
    task test_slot_reuse();
      mrb_tbl_desc narrow;
      mrb_tbl_desc wide;
      int bags = 0;
      start_block();
      make_table(9, TbFmtFp32, 64, 2048, 0, narrow);
      make_table(10, TbFmtFp32, 512, 2048, 0, wide);
      setup_queues(4);

      // every slot last held by an arrival bag
      u_host.job(random_job(0, 9, narrow, 96, 32, TbPoolSum, TbOrderArrival, TbOutFp32));
      bags += 96;
      drain();
      u_host.job(random_job(1, 10, wide, 48, 6, TbPoolSum, TbOrderDeterministic, TbOutFp32));
      u_host.job(random_job(2, 9, narrow, 48, 6, urand_range(0, 3), TbOrderDeterministic, TbOutFp32));
      bags += 96;
      drain();

      // the two orders side by side, so slots pass between them in both directions
      for (int round = 0; round < 3; round++) begin
        u_host.job(random_job(0, 9, narrow, 32, 32, urand_range(0, 3), TbOrderArrival));
        u_host.job(random_job(1, 10, wide, 16, 6, urand_range(0, 3), TbOrderDeterministic));
        u_host.job(random_job(2, 9, narrow, 32, 6, urand_range(0, 3), TbOrderDeterministic));
        u_host.job(random_job(3, 10, wide, 16, 12, urand_range(0, 3), TbOrderArrival));
        bags += 96;
      end
      drain();
      check_completion_counts();
      expect_vectors(bags);
    endtask

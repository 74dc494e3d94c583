    // tests of bags and segments on descriptors that are not valid, and of poisoned bags without rows

    task short_latency();
      for (int p = 0; p < 2; p++) begin
        mem[p].latency = 8;
        mem[p].jitter = 4;
        mem[p].write_latency = 8;
        mem[p].write_jitter = 4;
      end
    endtask

    // a descriptor as the staging registers take it, valid or not, over rows of random bytes
    task raw_table(input int t, input int fmt, input int dim, input int stride, input longint unsigned rows,
                   output mrb_tbl_desc d);
      longint version;
      longint unsigned span = rows * 64 * longint'(stride > 64 ? (stride + 63) / 64 : 1);
      d = new();
      d.fmt = fmt;
      d.dim = dim;
      d.rows = rows;
      d.stride = stride;
      d.base = table_heap;
      table_heap = (d.base + span + 4095) & ~64'hfff;
      void'(store.add_region(d.base, span / 64, 64, 16, TbFmtFp32, 0, {$urandom, $urandom}));
      u_host.tbl_load(t, d, version);
    endtask

    // drain, and stop the run when the queue hangs
    task settle(string what, longint unsigned limit = 60_000);
      drain(limit);
      if (sb.outstanding() != 0) tb_fatal($sformatf("%s: no record after %0d cycles", what, limit));
    endtask

    // the next job's offsets placed so that offsets[stop + 1] opens a 4 KiB page, whose first line the memory
    // holds; no burst crosses the page, so bags below stop form and bag stop waits for the release
    function longint unsigned hold_offsets(int stop);
      longint unsigned page = (u_host.heap + 8191) & ~64'hfff;
      u_host.next_off_addr = page - 4 * longint'(stop + 1);
      u_host.heap = page + 4096;
      for (int p = 0; p < 2; p++) mem[p].hold(page, 64);
      return page;
    endfunction

    task end_holds();
      for (int p = 0; p < 2; p++) mem[p].end_hold();
    endtask

    // bags dispatched since a count, until they reach want; more than want means the hold failed
    task wait_dispatched(input logic [31:0] since, input int want, input string what);
      logic [31:0] value;
      longint unsigned start = cycle;
      do u_host.read_counter(0, value); while (int'(value - since) < want && cycle - start < 20_000);
      repeat (200) @(posedge clk);
      u_host.read_counter(0, value);
      if (int'(value - since) != want)
        tb_error($sformatf("%s: %0d bags dispatched while bag %0d waits for its offsets", what, value - since, want));
    endtask

    function mrb_job bad_lookup(int q, int t, int out_fmt);
      mrb_job j = new();
      j.queue = q;
      j.table_id = t;
      j.pool = urand_range(0, 3);
      j.order = urand_range(0, 1);
      j.out_fmt = out_fmt;
      j.idx64 = $urandom % 2;
      j.off64 = $urandom % 2;
      j.tag = $urandom;
      return j;
    endfunction

    // Lookups on descriptors that are not valid, each followed by a good job on the same queue. Bag 0 leaves in
    // error as 8 elements, the record names BAD_DESC and bag 0, and mrb_train writes no byte past that vector.
    task bad_desc_jobs(int fmts[$], int dims[$], int strides[$], bit empty_first);
      mrb_tbl_desc good;
      start_block();
      short_latency();
      make_table(1, TbFmtFp32, 16, 64, 0, good, 0);
      setup_queues(1, 3);
      foreach (dims[i]) begin
        mrb_tbl_desc d;
        longint none[$];
        mrb_job j = bad_lookup(0, 0, i % 3);
        string what = $sformatf("format %0d dimension %0d stride %0d", fmts[i], dims[i], strides[i]);
        raw_table(0, fmts[i], dims[i], strides[i], 50, d);
        if (d.valid()) tb_error($sformatf("%s is a valid descriptor", what));
        if (empty_first) j.add_bag(none);
        else j.add_bag({1, 2}, {random_weight(), random_weight()});
        j.add_bag({3}, {random_weight()});
        u_host.job(j);
        settle(what);
        expect_error_regs(0, CodeBadDesc, 0, j.tag);
        u_host.clear_error(0);
        u_host.job(random_job(0, 1, good, 4, 3));
        settle($sformatf("good job after %s", what));
        u_host.expect_reg(u_host.queue_reg(0, u_host.QErrStatus), 0, 32'hff);
      end
      check_completion_counts();
    endtask

    task test_bad_desc_dims();
      bad_desc_jobs('{TbFmtFp32, TbFmtFp32, TbFmtFp32, TbFmtFp32}, '{0, 4, 520, 1016}, '{64, 64, 64, 64}, 0);
    endtask

    task test_bad_desc_empty();
      bad_desc_jobs('{5, 7, TbFmtFp32, TbFmtFp32, TbFmtFp32, TbFmtInt4}, '{16, 16, 12, 16, 32, 16},
                    '{64, 64, 64, 96, 64, 0}, 1);
    endtask

    // A commit reaches the job exactly at bag stop, which is empty except in the last round. Bags before it leave
    // normally and bag stop in error with the committed dimension, or with 8 elements where the committed
    // descriptor is not valid, and the record names SHAPE_CHANGE or BAD_DESC. mrb_train writes no more than that
    // vector at the address of bag stop.
    task commit_stop_jobs(mrb_tbl_desc targets[4]);
      int stops[4] = '{1, 17, 39, 9};
      mrb_tbl_desc d;
      longint version;
      start_block();
      short_latency();
      setup_queues(1, 3);
      make_table(0, TbFmtFp32, 24, 64, 0, d, 0);
      foreach (stops[i]) begin
        int stop = stops[i];
        mrb_tbl_desc nd = targets[i];
        int code = nd.valid() ? CodeShapeChange : CodeBadDesc;
        mrb_job j = bad_lookup(0, 0, i % 3);
        logic [31:0] since;
        string what = $sformatf("stop at bag %0d on format %0d dimension %0d stride %0d", stop, nd.fmt, nd.dim,
                                nd.stride);
        nd.base = d.base;
        nd.rows = d.rows;
        j.off64 = 0;
        for (int b = 0; b < 40; b++) begin
          longint rows[$];
          bit [31:0] wts[$];
          int n = b < stop ? urand_range(1, 4) : b == stop ? (i == 3 ? 2 : 0) : urand_range(0, 3);
          for (int r = 0; r < n; r++) begin
            rows.push_back(longint'($urandom % 64));
            wts.push_back(random_weight());
          end
          j.add_bag(rows, wts);
        end
        if (u_host.train) begin
          longint unsigned size = j.out_stride(d.dim);
          j.out_addr = u_host.alloc(size * 40 + 64, 64);
          store.add_window(j.out_addr, stop, size, d.dim * out_bytes(j.out_fmt), "output before the stop");
          store.add_window(j.out_addr + size * stop, 40 - stop, size,
                           (nd.valid() ? nd.dim : 8) * out_bytes(j.out_fmt), "output from the stop");
        end
        u_host.read_counter(0, since);
        void'(hold_offsets(stop));
        u_host.job_place(j);
        j.min_version = model.acked[0];
        model.plan_job(j, model.versions[0][j.min_version]);
        j.stop_bag = stop;
        j.stop_lo = stop;
        j.stop_code = code;
        j.stop_dispatched = 1;
        j.doorbell_cycle = cycle;
        sb.expect_job(j);
        u_host.producer[0]++;
        u_host.reg_write(u_host.queue_reg(0, u_host.QDoorbell), 32'(u_host.producer[0]));
        wait_dispatched(since, stop, what);
        u_host.tbl_load(0, nd, version);
        end_holds();
        settle(what);
        expect_error_regs(0, code, stop, j.tag);
        u_host.clear_error(0);
        u_host.tbl_load(0, d, version);
      end
      check_completion_counts();
    endtask

    function mrb_tbl_desc shape_of(int fmt, int dim, int stride);
      mrb_tbl_desc d = new();
      d.fmt = fmt;
      d.dim = dim;
      d.stride = stride;
      return d;
    endfunction

    task test_shape_empty();
      mrb_tbl_desc targets[4];
      foreach (targets[i]) targets[i] = shape_of(TbFmtFp32, 16, 64);
      commit_stop_jobs(targets);
    endtask

    task test_commit_bad_desc();
      commit_stop_jobs('{shape_of(TbFmtFp32, 0, 128), shape_of(7, 24, 128), shape_of(TbFmtFp32, 24, 64),
                         shape_of(TbFmtFp32, 12, 64)});
    endtask

`ifdef MRB_TB_TRAIN
    function bit [511:0] last_record(int q);
      return sb.records[q][sb.records[q].size()-1];
    endfunction

    // first bad bag and bags_done of the last record of queue q
    task expect_record_stop(int q, int bad, int least_done, int most_done, string what);
      bit [511:0] record = last_record(q);
      int done = int'(record[159:128]);
      if (record[127:96] != 32'(bad) || done < least_done || done > most_done)
        tb_error($sformatf("%s: record first bad bag 0x%0h and bags_done %0d, expected %0d and %0d to %0d", what,
                           record[127:96], done, bad, least_done, most_done));
    endtask

    task snapshot(longint unsigned addr, int bytes, ref bit [7:0] image[$]);
      for (int i = 0; i < bytes; i++) image.push_back(store.read_byte(addr + i));
    endtask

    task expect_unchanged(longint unsigned addr, bit [7:0] image[$], string what);
      foreach (image[i])
        if (store.read_byte(addr + i) != image[i]) begin
          tb_error($sformatf("%s: byte %0d at 0x%0h is 0x%0h, was 0x%0h", what, i, addr + i, store.read_byte(addr + i),
                             image[i]));
          break;
        end
    endtask

    // segments with 1 to 6 entries, or none where empty is set
    function mrb_job grad_segments(int q, int t, longint rows[$], bit empty[$], int optimizer);
      mrb_job j = new();
      j.queue = q;
      j.table_id = t;
      j.op = 2;
      j.pool = TbPoolWsum;
      j.optimizer = optimizer;
      j.oor = TbOorZero;
      j.idx64 = $urandom % 2;
      j.off64 = 0;
      j.tag = $urandom;
      j.lr = small_rate(-9, -5);
      j.eps = small_rate(-30, -20);
      j.seed = $urandom;
      foreach (rows[s]) begin
        longint uses[$];
        bit [31:0] wts[$];
        int n = empty[s] ? 0 : urand_range(1, 6);
        for (int i = 0; i < n; i++) begin
          uses.push_back(longint'($urandom % 50));
          wts.push_back(random_weight());
        end
        j.add_bag(uses, wts);
        j.seg_rows.push_back(rows[s]);
      end
      return j;
    endfunction

    // Gradient jobs on INT8_RW and INT4_RW tables and on descriptors that are not valid, with empty segments first,
    // after the first and everywhere. Each completes with BAD_DESC at segment 0, with bags_done 1 on the quantized
    // tables, and no row or state word changes.
    task test_grad_quant_empty();
      mrb_tbl_desc d[4];
      mrb_tbl_desc good;
      longint rows[$] = '{84, 7, 150, 233, 41, 299};
      start_block();
      short_latency();
      setup_queues(1, 4);
      make_table(2, TbFmtInt8, 32, 300, 0, d[0], 0);
      make_table(3, TbFmtInt4, 32, 300, 0, d[1], 0);
      raw_table(4, TbFmtFp32, 12, 64, 300, d[2]);
      raw_table(5, 7, 16, 64, 300, d[3]);
      make_table(6, TbFmtFp32, 32, 200, 0, good, 0);
      foreach (d[t])
        for (int pattern = 0; pattern < 3; pattern++) begin
          bit empty[$];
          mrb_job j;
          bit [7:0] images[$][$];
          string what = $sformatf("table %0d (format %0d dimension %0d) empty pattern %0d", 2 + t, d[t].fmt, d[t].dim,
                                  pattern);
          foreach (rows[s]) empty.push_back(pattern == 0 ? s == 0 : pattern == 1 ? s != 0 : 1);
          j = grad_segments(0, 2 + t, rows, empty, (t + pattern) % 2);
          j.state_addr = u_host.alloc(4 * 301, 64);
          foreach (rows[s]) begin
            bit [7:0] image[$];
            store.write32(j.state_addr + 4 * rows[s], small_rate(-6, 1));
            snapshot(d[t].row_addr(rows[s]), 64, image);
            snapshot(j.state_addr + 4 * rows[s], 4, image);
            images.push_back(image);
          end
          u_host.grad_job(j);
          settle(what);
          foreach (rows[s]) begin
            bit [7:0] row_image[$] = images[s][0:63];
            bit [7:0] state_image[$] = images[s][64:67];
            expect_unchanged(d[t].row_addr(rows[s]), row_image, $sformatf("%s segment %0d row %0d", what, s, rows[s]));
            expect_unchanged(j.state_addr + 4 * rows[s], state_image,
                             $sformatf("%s segment %0d state word of row %0d", what, s, rows[s]));
          end
          expect_record_stop(0, 0, 1, d[t].fmt >= TbFmtInt8 && d[t].valid() ? 1 : rows.size(), what);
          expect_error_regs(0, CodeBadDesc, 0, j.tag);
          u_host.clear_error(0);
        end

      // the queue goes on with a good job
      begin
        longint good_rows[$];
        pick_rows(12, 200, good_rows);
        u_host.grad_job(grad_plan_job(0, 6, good_rows, 1));
        settle("good gradient job");
        expect_no_error(0);
      end
      check_completion_counts();
      check_cpl_producers();
    endtask

    // row elements a zero-gradient step still changes (NaN payloads), and other special values
    function bit [31:0] special_word(int i);
      bit [31:0] specials[8] = '{32'h7f80_0001, 32'hffc0_beef, 32'h7fa5_5a5a, 32'h7f80_0000, 32'hff80_0000,
                                 32'h8000_0000, 32'h0000_0001, 32'h7f7f_ffff};
      if (i == 14) return 32'h7f80_00da;
      return chance(50) ? specials[$urandom % 8] : {1'($urandom), 8'(127 + urand_range(-4, 4)), 23'($urandom)};
    endfunction

    // byte spans of a row under two descriptors, which no other segment's row may touch
    function bit rows_apart(mrb_tbl_desc a, mrb_tbl_desc b, longint x, longint y);
      longint unsigned xs[2] = '{a.row_addr(x), b.row_addr(x)};
      longint unsigned xe[2] = '{a.row_addr(x) + a.stride, b.row_addr(x) + b.stride};
      longint unsigned ys[2] = '{a.row_addr(y), b.row_addr(y)};
      longint unsigned ye[2] = '{a.row_addr(y) + a.stride, b.row_addr(y) + b.stride};
      for (int i = 0; i < 2; i++)
        for (int k = 0; k < 2; k++) if (xs[i] < ye[k] && ys[k] < xe[i]) return 0;
      return 1;
    endfunction

    // An SGD job whose segments from 3 on are empty is stopped by a commit of another dimension or format, or of a
    // descriptor that is not valid, exactly at segment stop. Segments before it are updated, with the NaN payloads
    // of the empty ones made canonical, and the row of segment stop is never written under either descriptor.
    task test_grad_shape_empty();
      int stops[4] = '{3, 20, 39, 10};
      mrb_tbl_desc d;
      mrb_tbl_desc next[4];
      start_block();
      short_latency();
      setup_queues(1, 4);
      make_table(7, TbFmtFp32, 32, 400, 0, d, 0);
      for (int i = 0; i < 4; i++) next[i] = d.copy();
      next[0].dim = 16;
      next[0].stride = 64;
      next[1].fmt = TbFmtBf16;
      next[1].stride = 64;
      next[2].dim = 48;
      next[2].stride = 192;
      next[3].dim = 12;
      next[3].stride = 64;
      for (longint r = 0; r < 120; r++)
        for (int i = 0; i < 32; i++) store.write32(d.row_addr(r) + 4 * i, special_word(i));

      foreach (stops[i]) begin
        int stop = stops[i];
        mrb_tbl_desc nd = next[i];
        longint rows[$];
        bit empty[$];
        bit [7:0] old_image[$];
        bit [7:0] new_image[$];
        mrb_job j;
        logic [31:0] since;
        longint version;
        int code = nd.valid() ? CodeShapeChange : CodeBadDesc;
        string what = $sformatf("stop at segment %0d on format %0d dimension %0d", stop, nd.fmt, nd.dim);
        if (i > 0) u_host.tbl_load(7, d, version);

        // distinct rows below 120, none touching the bytes of the stop row under either descriptor
        while (rows.size() < 40) begin
          longint row = longint'($urandom % 120);
          bit ok = 1;
          foreach (rows[s]) if (rows[s] == row) ok = 0;
          if (rows.size() == stop) foreach (rows[s]) ok &= rows_apart(d, nd, row, rows[s]);
          else if (rows.size() > stop) ok &= rows_apart(d, nd, row, rows[stop]);
          if (ok) rows.push_back(row);
        end
        foreach (rows[s]) empty.push_back(s >= 3);
        j = grad_segments(0, 7, rows, empty, 0);
        snapshot(d.row_addr(rows[stop]), d.stride, old_image);
        snapshot(nd.row_addr(rows[stop]), nd.stride, new_image);

        u_host.read_counter(0, since);
        void'(hold_offsets(stop));
        u_host.grad_job(j);

        // segments after the stop that are already dispatched may be updated under the new descriptor
        store.row_windows.delete(d.row_addr(rows[stop]));
        if (nd.valid())
          for (int s = stop + 1; s < rows.size(); s++) store.add_row_window(nd.row_addr(rows[s]), row_size(nd.fmt, nd.dim));
        for (int s = stop; s < rows.size(); s++) j.plan.status[s] = SegAfterStop;
        j.plan.stop_segment = stop;
        j.plan.code = code;
        j.plan.first_bad = stop;

        wait_dispatched(since, stop, what);
        u_host.tbl_load(7, nd, version);
        end_holds();
        settle(what);
        expect_unchanged(d.row_addr(rows[stop]), old_image, $sformatf("%s, row %0d as first laid out", what, rows[stop]));
        expect_unchanged(nd.row_addr(rows[stop]), new_image, $sformatf("%s, row %0d as committed", what, rows[stop]));
        expect_record_stop(0, stop, stop + 1, rows.size(), what);
        expect_error_regs(0, code, stop, j.tag);
        u_host.clear_error(0);
        model.row_image.delete();
        store.row_windows.delete();
      end
      check_completion_counts();
      check_cpl_producers();
    endtask
`endif

    task run_bad_test(input string name, output bit known);
      known = 1;
      case (name)
        "bad_desc_dims": test_bad_desc_dims();
        "bad_desc_empty": test_bad_desc_empty();
        "shape_empty": test_shape_empty();
        "commit_bad_desc": test_commit_bad_desc();
`ifdef MRB_TB_TRAIN
        "grad_quant_empty": test_grad_quant_empty();
        "grad_shape_empty": test_grad_shape_empty();
`endif
        default: known = 0;
      endcase
    endtask

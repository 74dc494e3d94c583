    // lines of every table row before the test writes any, keyed by address
    bit [511:0] hot_before[longint unsigned];
    // final rows worked out by the test where the model's doorbell order does not decide them
    bit [7:0] hot_final[longint unsigned][];

    // updates of the watched rows: queue, job and segment, in each queue's order
    int hot_update_row[$];
    int hot_update_queue[$];
    mrb_job hot_update_job[$];
    int hot_update_segment[$];

    // every whole or partial row value seen in memory, in the order seen
    int hot_seen_row[$];
    bit [7:0] hot_seen_data[$][];
    bit hot_watch_stop;
    mrb_job hot_jobs[$];
    int hot_posters_done;

    function void hot_snapshot(mrb_tbl_desc d);
      for (longint unsigned a = d.base; a < d.base + d.rows * longint'(d.stride); a += 64) hot_before[a] = store.read_line(a);
    endfunction

    function void hot_drop_write_watch(longint unsigned addr);
      foreach (store.write_watches[i])
        if (store.write_watches[i].lo == addr) begin
          store.write_watches.delete(i);
          return;
        end
    endfunction

    // Every row of the table against its value before the test with the model's updates applied, padding included.
    function void hot_check_table(string what, mrb_tbl_desc d);
      int n = row_size(d.fmt, d.dim);
      int bad = 0;
      int updated = 0;
      for (longint r = 0; r < longint'(d.rows); r++) begin
        longint unsigned addr = d.row_addr(r);
        bit [7:0] want[];
        bit replaced = 1;
        if (hot_final.exists(addr)) want = hot_final[addr];
        else if (model.row_image.exists(addr)) want = model.row_image[addr];
        else replaced = 0;
        if (replaced) updated++;
        for (int k = 0; k < d.stride / 64; k++) begin
          bit [511:0] line = store.read_line(addr + 64 * k);
          bit [511:0] expected = hot_before[addr+64*k];
          if (replaced) for (int i = 0; i < 64 && 64 * k + i < n; i++) expected[8*i+:8] = want[64*k+i];
          if (line != expected) begin
            if (bad < 4)
              for (int i = 0; i < 64; i++)
                if (line[8*i+:8] != expected[8*i+:8]) begin
                  tb_error($sformatf("%s: row %0d byte %0d is 0x%0h, the model gives 0x%0h (%s)", what, r, 64 * k + i,
                                     line[8*i+:8], expected[8*i+:8], replaced ? "updated row" : "row never updated"));
                  break;
                end
            bad++;
            break;
          end
        end
      end
      if (bad > 4) tb_error($sformatf("%s: %0d rows differ from the model", what, bad));
      if (bad == 0) tb_note($sformatf("%s: all %0d rows match the model, %0d of them updated", what, d.rows, updated));
    endfunction

    // the state word of every Adagrad segment against the model, whose state arrays are per job
    function void hot_check_state(mrb_job jobs[$]);
      int words = 0;
      foreach (jobs[n]) begin
        mrb_job j = jobs[n];
        if (j.optimizer != 1 || j.plan == null) continue;
        foreach (j.plan.status[s]) begin
          bit [31:0] want;
          bit [31:0] seen;
          if (j.plan.status[s] != SegUpdate) continue;
          want = model.state_image[j.plan.state_addr[s]];
          seen = store.read32(j.plan.state_addr[s]);
          words++;
          if (seen != want) begin
            tb_error($sformatf("queue %0d job tag 0x%0h segment %0d row %0d: state word 0x%0h, the model gives 0x%0h",
                               j.queue, j.tag, s, j.seg_rows[s], seen, want));
            return;
          end
        end
      end
      tb_note($sformatf("%0d state words match the model", words));
    endfunction

    task hot_post_grad(mrb_job j, string role);
      u_host.grad_job(j);
      tb_note($sformatf("queue %0d gradient job tag 0x%0h, %s: table %0d, optimizer %0d, %0d segments", j.queue, j.tag,
                        role, j.table_id, j.optimizer, j.num_bags()));
    endtask

    // jobs that need no locked row complete within bound cycles of posted
    task hot_expect_done(input string what, input mrb_job jobs[$], input longint unsigned posted,
                         input longint unsigned bound);
      bit busy = 1;
      while (busy && cycle - posted < bound) begin
        busy = 0;
        foreach (jobs[i]) if (mix_pending(jobs[i])) busy = 1;
        if (busy) @(posedge clk);
      end
      foreach (jobs[i])
        if (mix_pending(jobs[i])) begin
          string progress = $sformatf("%0d of %0d vectors out", jobs[i].next_bag, jobs[i].num_bags());
          if (jobs[i].op == 2) progress = $sformatf("no record of its %0d segments", jobs[i].num_bags());
          tb_error($sformatf("%s: queue %0d %s job tag 0x%0h not complete %0d cycles after posting with the lock held, %s",
                             what, jobs[i].queue, mix_kind(jobs[i]), jobs[i].tag, bound, progress));
        end
      if (!busy) tb_note($sformatf("%s: done %0d cycles after posting", what, cycle - posted));
    endtask

    task hot_release(int t, mrb_tbl_desc d, longint row);
      hot_drop_write_watch(d.row_addr(row));
      mix_release_row(t, d, row);
    endtask

    // Row 23 of an FP32 table of dimension 32 is locked by software and rewritten. Queue 2 runs an SGD job of
    // 200 segments of which 20 to 150 are on row 23. A second gradient job and two lookups on other queues must
    // complete under the lock, and queue 2 after the release.
    task test_lock_grad_hot();
      localparam longint Locked = 23;
      localparam longint Donor = 4999;
      localparam int HotSegments = 200;
      localparam int OtherSegments = 60;
      localparam longint HotRows = 1000;
      localparam longint OtherRows = 2000;
      localparam int Lag = 1500;
      // Each job under the lock needs about ten dependent accesses of at most 6 cycles and a few thousand beats,
      // so 40,000 cycles is far beyond their time with the optimizer traffic added.
      localparam longint unsigned Bound = 40_000;
      mrb_tbl_desc d;
      mrb_tbl_desc other_desc;
      mrb_patch patch;
      mrb_job hot;
      mrb_job second;
      mrb_job others[$];
      longint avoid[$];
      longint none[$];
      longint rows[$];
      bit on_locked[$];
      int locked_count = urand_range(20, 150);
      int other_table = chance(50) ? 1 : 0;
      int rows_before;
      longint unsigned posted;
      start_block();
      short_memory();
      make_table(0, TbFmtFp32, 32, 5000, 0, d);
      hot_snapshot(d);
      other_desc = d;
      if (other_table == 1) begin
        make_table(1, chance(50) ? TbFmtBf16 : TbFmtFp32, 8 * urand_range(1, 16), 3000, 0, other_desc);
        hot_snapshot(other_desc);
      end
      tb_note($sformatf("%0d of %0d segments on row 23, second job on table %0d (format %0d, dimension %0d)",
                        locked_count, HotSegments, other_table, other_desc.fmt, other_desc.dim));
      u_host.queue_setup(0, 4, 1, 1, 0);
      u_host.queue_setup(1, 4, 0, 1, 0);
      u_host.queue_setup(2, 4, 0, 2, 0);
      u_host.queue_setup(3, 4, 2, 1, 0);
      avoid = {Locked, Donor};
      for (longint r = 0; r < HotSegments; r++) avoid.push_back(HotRows + r);
      for (longint r = 0; r < OtherSegments; r++) avoid.push_back(OtherRows + r);

      mix_lock_row(0, d, Locked, Donor, patch);
      store.add_write_watch(d.row_addr(Locked), d.stride, "row 23 locked by software");

      // the locked segments at random places among the 200
      repeat (locked_count) on_locked.push_back(1);
      repeat (HotSegments - locked_count) on_locked.insert(urand_range(0, on_locked.size()), 0);
      foreach (on_locked[s]) rows.push_back(on_locked[s] ? Locked : HotRows + s);
      hot = grad_plan_job(2, 0, rows, 0, 3);
      rows_before = sb.rows_checked;
      hot_post_grad(hot, "segments on the locked row");
      repeat (Lag) @(posedge clk);

      rows.delete();
      for (int s = 0; s < OtherSegments; s++) rows.push_back(OtherRows + s);
      second = grad_plan_job(3, other_table, rows, urand_range(0, 1), 3);
      others.push_back(second);
      others.push_back(mix_cold_job(0, 0, d, avoid, {Locked - 1, Locked + 1}, 40, 12));
      others.push_back(mix_cold_job(1, other_table, other_desc, avoid, none, 30, 12));
      posted = cycle;
      hot_post_grad(second, "rows clear of the lock");
      for (int i = 1; i < others.size(); i++) mix_post(others[i], "lookup under the lock");
      hot_expect_done("jobs beside the locked row", others, posted, Bound);
      if (!mix_pending(hot)) tb_error("record of the queue 2 gradient job written while row 23 was locked by software");

      hot_release(0, d, Locked);
      drain(400_000);
      for (int q = 0; q < 4; q++) expect_no_error(q);
      if (sb.rows_checked - rows_before != HotSegments - locked_count + 1 + OtherSegments)
        tb_error($sformatf("%0d gradient rows checked, %0d expected", sb.rows_checked - rows_before,
                           HotSegments - locked_count + 1 + OtherSegments));
      hot_check_table("table 0", d);
      if (other_table == 1) hot_check_table("table 1", other_desc);
      hot_check_state({hot, second});
      check_completion_counts();
      check_cpl_producers();
    endtask

    // The shape of lock_mix_grad on three tables of different widths. Software locks row 23 of an FP32 table of
    // dimension 512 or 256 that segment 12 of queue 2's job needs, while queue 3 updates a BF16 table of dimension 16
    // and queue 4 an FP32 table of dimension 128, each with two jobs that share rows.
    task test_lock_grad_widths();
      localparam longint Locked = 23;
      localparam int LockedSegment = 12;
      localparam int FirstSegments = 160;
      localparam int Segments = 40;
      localparam longint FirstRows = 200;
      localparam int Lag = 1500;
      // two jobs of 40 segments per queue, each about ten dependent accesses and a few thousand beats
      localparam longint unsigned Bound = 40_000;
      mrb_tbl_desc wide;
      mrb_tbl_desc narrow;
      mrb_tbl_desc middle;
      mrb_patch patch;
      mrb_job first;
      mrb_job all[$];
      mrb_job prior[$];
      mrb_job others[$];
      longint avoid[$];
      longint avoid_middle[$];
      longint none[$];
      longint rows[$];
      longint unsigned prior_posted;
      longint unsigned posted;
      int rows_before;
      int expected_rows;
      start_block();
      short_memory();
      make_table(0, TbFmtFp32, chance(50) ? 512 : 256, 1200, 0, wide);
      make_table(1, TbFmtBf16, 16, 3000, 0, narrow);
      make_table(2, TbFmtFp32, 128, 2000, 0, middle);
      hot_snapshot(wide);
      hot_snapshot(narrow);
      hot_snapshot(middle);
      tb_note($sformatf("table 0 dimension %0d", wide.dim));
      u_host.queue_setup(1, 4, 0, 1, 0);
      u_host.queue_setup(2, 4, 0, 2, 0);
      u_host.queue_setup(3, 4, 2, 1, 0);
      u_host.queue_setup(4, 4, 3, 4, 6);
      u_host.queue_setup(5, 4, 1, 1, 0);
      avoid.push_back(Locked);
      for (longint r = 0; r < FirstSegments; r++) avoid.push_back(FirstRows + r);

      prior.push_back(mix_cold_job(1, 0, wide, avoid, {Locked - 1, Locked + 1}, 40, 8));
      prior_posted = cycle;
      mix_post(prior[0], "lookup before the lock");
      repeat (urand_range(100, 300)) @(posedge clk);

      mix_lock_row(0, wide, Locked, longint'(wide.rows) - 1, patch);
      store.add_write_watch(wide.row_addr(Locked), wide.stride, "row 23 locked by software");
      for (int s = 0; s < FirstSegments; s++) rows.push_back(s == LockedSegment ? Locked : FirstRows + s);
      first = grad_plan_job(2, 0, rows, urand_range(0, 1), 3);
      rows_before = sb.rows_checked;
      hot_post_grad(first, "segment 12 on the locked row");
      all.push_back(first);
      expected_rows = FirstSegments;
      repeat (Lag) @(posedge clk);

      // the second job of each queue repeats half the rows of its first
      for (int q = 3; q <= 4; q++) begin
        mrb_tbl_desc d = q == 3 ? narrow : middle;
        longint picked[$];
        longint later[$];
        bit distinct[longint];
        pick_rows(Segments, 1000, picked);
        foreach (picked[s]) picked[s] += 500;
        for (int s = 0; s < Segments; s++) later.push_back(s % 2 == 0 ? picked[s] : 1500 + longint'(s));
        foreach (picked[s]) distinct[picked[s]] = 1;
        foreach (later[s]) distinct[later[s]] = 1;
        expected_rows += distinct.num();
        if (q == 4) foreach (distinct[row]) avoid_middle.push_back(row);
        others.push_back(grad_plan_job(q, q - 2, picked, urand_range(0, 1), 4));
        others.push_back(grad_plan_job(q, q - 2, later, urand_range(0, 1), 4));
      end
      others.push_back(mix_cold_job(1, 0, wide, avoid, {Locked - 1, Locked + 1}, 20, 8));
      others.push_back(mix_cold_job(5, 2, middle, avoid_middle, none, 20, 8));
      posted = cycle;
      foreach (others[i])
        if (others[i].op == 2) begin
          hot_post_grad(others[i], "rows clear of the lock");
          all.push_back(others[i]);
        end else mix_post(others[i], "lookup under the lock");
      mix_expect_done("lookup posted before the lock", prior, prior_posted);
      hot_expect_done("jobs beside the locked row", others, posted, Bound);
      if (!mix_pending(first)) tb_error("record of the queue 2 gradient job written while row 23 was locked by software");

      hot_release(0, wide, Locked);
      drain(400_000);
      for (int q = 1; q <= 5; q++) expect_no_error(q);
      if (sb.rows_checked - rows_before != expected_rows)
        tb_error($sformatf("%0d gradient rows checked, %0d expected", sb.rows_checked - rows_before, expected_rows));
      hot_check_table("table 0", wide);
      hot_check_table("table 1", narrow);
      hot_check_table("table 2", middle);
      hot_check_state(all);
      check_completion_counts();
      check_cpl_producers();
    endtask

    // Memory values of the watched rows, recorded whenever one changes. A row written by more than one burst
    // shows partial values in between, which match no update.
    task hot_watch_rows(mrb_tbl_desc d, longint rows[$]);
      int n = row_size(d.fmt, d.dim);
      int lines = (n + 63) / 64;
      bit [511:0] last[$];
      foreach (rows[i])
        for (int k = 0; k < lines; k++) begin
          longint unsigned addr = d.row_addr(rows[i]) + 64 * k;
          store.lines[addr>>6] = store.read_line(addr);
          last.push_back(store.lines[addr>>6]);
        end
      while (!hot_watch_stop) begin
        @(posedge clk);
        foreach (rows[i]) begin
          bit changed = 0;
          for (int k = 0; k < lines; k++) begin
            bit [511:0] line = store.read_line(d.row_addr(rows[i]) + 64 * k);
            if (line != last[i*lines+k]) begin
              last[i*lines+k] = line;
              changed = 1;
            end
          end
          if (changed) begin
            bit [7:0] bytes[];
            model.read_bytes(d.row_addr(rows[i]), n, bytes);
            hot_seen_row.push_back(i);
            hot_seen_data.push_back(bytes);
          end
        end
      end
    endtask

    // the row that update k gives from old_row
    function void hot_step(int k, mrb_tbl_desc d, longint row, bit [7:0] old_row[], output bit [7:0] new_row[]);
      mrb_job j = hot_update_job[k];
      int s = hot_update_segment[k];
      bit [31:0] g[];
      bit grad_error;
      bit [31:0] new_state;
      model.grad_of(j, s, d.dim, g, grad_error);
      model.optim_step(j, d, row, old_row, g, j.plan.old_state[s], new_row, new_state);
    endfunction

    // The values each hot row showed in memory, in order, must be explained by applying every update of the row
    // once, each queue's updates in its own order and the queues interleaved freely. A value seen must be the
    // next update of some queue applied to the value before it. An update that leaves the row as it was
    // shows nothing (BF16 stochastic rounding can do that), and a value that no update gives counts as a row
    // written by more than one burst. The interleavings are searched depth first with those three moves.
    // hot_final holds each row's value before the test on entry, and its final value on return.
    function void hot_match_rows(mrb_tbl_desc d, longint rows[$], int queues);
      localparam int StepLimit = 20_000;
      foreach (rows[i]) begin
        int updates[$];
        int first[$];
        int count[$];
        int seen[$];
        int frame_seen[$];
        int frame_move[$];
        int frame_heads[$];
        bit [7:0] frame_row[$][];
        int best = -1;
        int best_heads[$];
        int steps = 0;
        bit found = 0;
        int moves = 2 * queues + 1;
        longint row = rows[i];
        bit [7:0] final_row[];
        for (int q = 0; q < queues; q++) begin
          first.push_back(updates.size());
          foreach (hot_update_row[k]) if (hot_update_row[k] == i && hot_update_queue[k] == q) updates.push_back(k);
          count.push_back(updates.size() - first[q]);
        end
        foreach (hot_seen_row[o]) if (hot_seen_row[o] == i) seen.push_back(o);

        frame_seen.push_back(0);
        frame_move.push_back(0);
        for (int q = 0; q < queues; q++) frame_heads.push_back(0);
        frame_row.push_back(hot_final[d.row_addr(row)]);
        while (frame_seen.size() != 0 && !found && steps < StepLimit) begin
          int top = frame_seen.size() - 1;
          int o = frame_seen[top];
          int m = frame_move[top];
          int applied = 0;
          bit done = 1;
          int q;
          bit [7:0] current[] = frame_row[top];
          bit [7:0] next_row[];
          steps++;
          for (int p = 0; p < queues; p++) begin
            applied += frame_heads[top*queues+p];
            if (frame_heads[top*queues+p] < count[p]) done = 0;
          end
          if (applied > best) begin
            best = applied;
            best_heads.delete();
            for (int p = 0; p < queues; p++) best_heads.push_back(frame_heads[top*queues+p]);
          end
          if (done && o == seen.size()) begin
            found = 1;
            break;
          end
          if (m >= moves) begin
            void'(frame_seen.pop_back());
            void'(frame_move.pop_back());
            repeat (queues) void'(frame_heads.pop_back());
            void'(frame_row.pop_back());
            continue;
          end
          frame_move[top] = m + 1;
          q = m % queues;
          if (m < 2 * queues) begin
            int head = frame_heads[top*queues+q];
            if (head >= count[q]) continue;
            hot_step(updates[first[q]+head], d, row, current, next_row);
            // seen value, or no change
            if (m < queues ? (o < seen.size() && next_row == hot_seen_data[seen[o]]) : next_row == current) begin
              frame_seen.push_back(m < queues ? o + 1 : o);
              frame_move.push_back(0);
              for (int p = 0; p < queues; p++) frame_heads.push_back(frame_heads[top*queues+p] + (p == q));
              frame_row.push_back(next_row);
            end
          end else if (o < seen.size()) begin
            // a partial value, only where no update gives it
            bit explained = 0;
            for (int p = 0; p < queues; p++) begin
              int head = frame_heads[top*queues+p];
              if (head >= count[p]) continue;
              hot_step(updates[first[p]+head], d, row, current, next_row);
              if (next_row == hot_seen_data[seen[o]]) explained = 1;
            end
            if (!explained) begin
              frame_seen.push_back(o + 1);
              frame_move.push_back(0);
              for (int p = 0; p < queues; p++) frame_heads.push_back(frame_heads[top*queues+p]);
              frame_row.push_back(current);
            end
          end
        end

        if (!found) begin
          string heads = "";
          for (int q = 0; q < queues; q++)
            if (best_heads[q] < count[q]) begin
              int k = updates[first[q]+best_heads[q]];
              heads = {heads, $sformatf(", queue %0d stops at job tag 0x%0h segment %0d with %0d of its %0d updates", q,
                                        hot_update_job[k].tag, hot_update_segment[k], best_heads[q], count[q])};
            end
          tb_error($sformatf("hot row %0d: %0d values seen in memory, no order of its %0d updates gives them, at most %0d placed%s%s",
                             row, seen.size(), updates.size(), best, heads,
                             steps >= StepLimit ? " (search cut at its step limit)" : ""));
          continue;
        end
        begin
          int top = frame_seen.size() - 1;
          int partial = seen.size();
          int unchanged = 0;
          // one frame per move from the start, so the moves that consumed a value are told by frame_seen
          for (int f = 1; f <= top; f++) begin
            int placed = 0;
            int placed_before = 0;
            for (int p = 0; p < queues; p++) begin
              placed += frame_heads[f*queues+p];
              placed_before += frame_heads[(f-1)*queues+p];
            end
            if (placed != placed_before && frame_seen[f] != frame_seen[f-1]) partial--;
            if (placed != placed_before && frame_seen[f] == frame_seen[f-1]) unchanged++;
          end
          // a partial value holds each 64-byte line of the row before or of the next value placed
          for (int f = 1; f <= top; f++) begin
            int placed = 0;
            int placed_before = 0;
            int after = top;
            for (int p = 0; p < queues; p++) begin
              placed += frame_heads[f*queues+p];
              placed_before += frame_heads[(f-1)*queues+p];
            end
            if (placed != placed_before) continue;
            for (int g = f + 1; g <= top; g++)
              if (frame_seen[g] != frame_seen[g-1] && frame_row[g] != frame_row[g-1]) begin
                after = g;
                break;
              end
            for (int i = 0; i < frame_row[f].size(); i++) begin
              bit [7:0] value = hot_seen_data[seen[frame_seen[f]-1]][i];
              int line = i / 64;
              bit before_line = 1;
              bit after_line = 1;
              for (int b = 64 * line; b < 64 * line + 64 && b < frame_row[f].size(); b++) begin
                if (hot_seen_data[seen[frame_seen[f]-1]][b] != frame_row[f-1][b]) before_line = 0;
                if (hot_seen_data[seen[frame_seen[f]-1]][b] != frame_row[after][b]) after_line = 0;
              end
              if (!before_line && !after_line) begin
                tb_error($sformatf("hot row %0d: a value seen in memory is no update and its byte %0d (0x%0h) is in a line of neither the row before nor the row after",
                                   row, i, value));
                break;
              end
            end
          end
          model.read_bytes(d.row_addr(row), frame_row[top].size(), final_row);
          if (final_row != frame_row[top]) tb_error($sformatf("hot row %0d changed after its last update", row));
          else
            tb_note($sformatf("hot row %0d: %0d updates placed in the order memory showed them, %0d of them without a change, %0d partial values",
                              row, updates.size(), unchanged, partial));
          hot_final[d.row_addr(row)] = frame_row[top];
        end
      end
    endfunction

    // jobs of one gradient queue, each with segments on hot rows and on rows of the queue's own above 1000
    task hot_post_queue(mrb_tbl_desc d, longint hot[$], int queue_id, int jobs);
      for (int n = 0; n < jobs; n++) begin
        longint rows[$];
        mrb_job j;
        repeat (urand_range(20, 40))
          rows.push_back(chance(60) ? hot[urand_range(0, hot.size() - 1)] : 1000 + 700 * queue_id + longint'(urand_range(0, 99)));
        j = grad_plan_job(queue_id, 0, rows, urand_range(0, 1), 4);
        foreach (hot[i]) j.unchecked.push_back(d.row_addr(hot[i]));
        hot_post_grad(j, "segments on hot rows");
        hot_jobs.push_back(j);
        foreach (rows[s])
          foreach (hot[i])
            if (rows[s] == hot[i]) begin
              hot_update_row.push_back(i);
              hot_update_queue.push_back(queue_id);
              hot_update_job.push_back(j);
              hot_update_segment.push_back(s);
            end
        repeat (urand_range(200, 3000)) @(posedge clk);
      end
      hot_posters_done++;
    endtask

    // Software locks one to three hot rows, holds them and releases them, round after round. Nothing is written
    // under these locks, so the model of the updates does not depend on where they fall.
    task hot_lock_rounds(mrb_tbl_desc d, longint hot[$], int rounds, output longint unsigned last_release);
      localparam longint unsigned AckLimit = 40_000;
      repeat (urand_range(100, 600)) @(posedge clk);
      for (int round = 0; round < rounds; round++) begin
        int picked[$];
        int count = urand_range(1, 3);
        while (picked.size() < count) begin
          int i = urand_range(0, hot.size() - 1);
          if (!(i inside {picked})) picked.push_back(i);
        end
        foreach (picked[p]) begin
          bit slverr;
          bit seen;
          int cycles;
          longint row = hot[picked[p]];
          longint unsigned addr = d.row_addr(row);
          u_host.lock_command(0, row, 1, slverr, cycles);
          if (slverr) tb_error($sformatf("lock of hot row %0d refused", row));
          u_host.wait_lock_status(0, AckLimit, seen);
          if (!seen) tb_fatal($sformatf("round %0d: no lock acknowledge for hot row %0d within %0d cycles", round, row,
                                        AckLimit));
          void'(store.add_watch(addr, 64 * row_beat_count(d.fmt, d.dim), $sformatf("hot row %0d locked by software", row)));
          store.add_write_watch(addr, d.stride, $sformatf("hot row %0d locked by software", row));
        end
        repeat (urand_range(50, 3000)) @(posedge clk);
        foreach (picked[p]) hot_release(0, d, hot[picked[p]]);
        last_release = cycle;
        repeat (urand_range(0, 1500)) @(posedge clk);
      end
    endtask

    // Four gradient queues update eight hot rows and rows of their own, SGD and Adagrad mixed, while software
    // locks and releases hot rows again and again. Every row and state word ends as the model gives it, and every
    // job completes within a bound after the last release.
    task test_grad_release_drain();
      localparam int Queues = 4;
      localparam int HotCount = 8;
      localparam int JobsPerQueue = 3;
      localparam int Rounds = 8;
      // A hot row takes up to about 50 updates, each a lock, a read and two writes of a few tens of cycles at
      // 1 to 6 cycles of memory latency, so 200,000 cycles covers every update of all hot rows one after another.
      localparam longint unsigned DrainBound = 200_000;
      mrb_tbl_desc d;
      longint hot[$];
      longint unsigned last_release;
      int rows_before;
      start_block();
      short_memory();
      make_table(0, chance(50) ? TbFmtFp32 : TbFmtBf16, chance(50) ? 32 : 64, 4000, 0, d);
      hot_snapshot(d);
      tb_note($sformatf("table 0 format %0d dimension %0d stride %0d", d.fmt, d.dim, d.stride));
      for (int q = 0; q < Queues; q++) u_host.queue_setup(q, 4, q % 2, urand_range(1, 4), 0);
      pick_rows(HotCount, 900, hot);
      foreach (hot[i]) begin
        bit [7:0] bytes[];
        hot[i] += 100;
        model.read_bytes(d.row_addr(hot[i]), row_size(d.fmt, d.dim), bytes);
        hot_final[d.row_addr(hot[i])] = bytes;
      end
      tb_note($sformatf("hot rows %p", hot));
      hot_jobs.delete();
      hot_update_row.delete();
      hot_update_queue.delete();
      hot_update_job.delete();
      hot_update_segment.delete();
      hot_seen_row.delete();
      hot_seen_data.delete();
      hot_watch_stop = 0;
      hot_posters_done = 0;
      rows_before = sb.rows_checked;

      fork
        hot_watch_rows(d, hot);
      join_none
      for (int q = 0; q < Queues; q++)
        fork
          automatic int queue_id = q;
          hot_post_queue(d, hot, queue_id, JobsPerQueue);
        join_none
      hot_lock_rounds(d, hot, Rounds, last_release);
      while (hot_posters_done < Queues) @(posedge clk);

      // completion after the last release
      while (sb.outstanding() != 0 && cycle - last_release < DrainBound) @(posedge clk);
      if (sb.outstanding() != 0) begin
        for (int q = 0; q < Queues; q++)
          foreach (sb.pending[q][i])
            tb_error($sformatf("queue %0d job tag 0x%0h without a record %0d cycles after the last release", q,
                               sb.pending[q][i].tag, DrainBound));
        drain(400_000);
      end else tb_note($sformatf("every job done %0d cycles after the last release", cycle - last_release));
      repeat (20) @(posedge clk);
      hot_watch_stop = 1;
      repeat (2) @(posedge clk);

      for (int q = 0; q < Queues; q++) expect_no_error(q);
      tb_note($sformatf("%0d jobs, %0d updates of hot rows, %0d row values seen", hot_jobs.size(), hot_update_row.size(),
                        hot_seen_row.size()));
      hot_match_rows(d, hot, Queues);
      if (sb.rows_checked == rows_before) tb_error("no gradient row checked by the scoreboard");
      hot_check_table("table 0", d);
      hot_check_state(hot_jobs);
      check_completion_counts();
      check_cpl_producers();
    endtask

    task run_gradhot_test(input string name, output bit known);
      known = 1;
      case (name)
        "lock_grad_hot": test_lock_grad_hot();
        "lock_grad_widths": test_lock_grad_widths();
        "grad_release_drain": test_grad_release_drain();
        default: known = 0;
      endcase
    endtask

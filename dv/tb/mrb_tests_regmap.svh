    task expect_unmapped(input logic [15:0] addr);
      logic [31:0] value;
      bit slverr;
      u_host.apb_access(0, addr, 32'h0, 4'h0, value, slverr);
      if (!slverr || value != 0)
        tb_error($sformatf("unmapped read of 0x%0h: PSLVERR %0d data 0x%0h", addr, slverr, value));
    endtask

    // Every mapped register against the register map. Registers whose reset value the map does
    // not give read as zero, as the map's tables and descriptors do after reset.
    task check_reset_map(input string when, input longint unsigned ready_cycle);
      logic [15:0] global_zero[17];
      logic [15:0] queue_zero[13];
      logic [15:0] unmapped[15];
      logic [31:0] value;
      int errors_before;
      int accesses_before;
      global_zero = '{16'h0010, 16'h0014, 16'h0018, 16'h001c, 16'h0020, 16'h0100, 16'h0104, 16'h0108,
                      16'h010c, 16'h0110, 16'h0114, 16'h0118, 16'h011c, 16'h0120, 16'h0140, 16'h0144,
                      16'h0148};
      queue_zero = '{16'h00, 16'h04, 16'h08, 16'h0c, 16'h10, 16'h14, 16'h18, 16'h1c, 16'h24, 16'h28,
                     16'h2c, 16'h30, 16'h34};
      unmapped = '{16'h0008, 16'h000c, 16'h0024, 16'h00fc, 16'h0124, 16'h013c, 16'h014c, 16'h01fc,
                   16'h0230, 16'h03fc, 16'h0800, 16'h0ffc, 16'h1800, 16'h1ffc, 16'hfffc};
      errors_before = error_count;
      accesses_before = u_host.apb_accesses;

      // global registers
      u_host.expect_reg(u_host.RegId, 32'h4D52_4231);
      u_host.expect_reg(u_host.RegHwConfig, {8'd2, 8'd16, 8'd64, 8'd0});
      foreach (global_zero[i]) u_host.expect_reg(global_zero[i], 0);
      for (int i = 0; i < 11; i++) u_host.expect_reg(u_host.RegCounter + 16'(4 * i), 0);

      // the cycle counter restarts at the release
      u_host.reg_read(u_host.RegCounter + 16'(4 * 11), value);
      if (value == 0 || longint'(value) > cycle - ready_cycle + 8)
        tb_error($sformatf("%s: COUNTER[11] reads %0d, %0d cycles after the release", when, value,
                           cycle - ready_cycle + 3));

      // queue registers
      for (int q = 0; q < 16; q++) begin
        foreach (queue_zero[i]) u_host.expect_reg(u_host.queue_reg(q, queue_zero[i]), 0);
        u_host.expect_reg(u_host.queue_reg(q, u_host.QErrBag), 32'hffff_ffff);
        u_host.expect_reg(u_host.queue_reg(q, u_host.QStatus), 32'h1);
        expect_unmapped(u_host.queue_reg(q, 16'h3c));
      end

      // table registers
      for (int t = 0; t < 64; t++) begin
        for (int offset = 0; offset < 'h1c; offset += 4)
          u_host.expect_reg(u_host.table_reg(t, 16'(offset)), 0);
        expect_unmapped(u_host.table_reg(t, 16'h1c));
      end

      // holes in the map and tables past the last
      foreach (unmapped[i]) expect_unmapped(unmapped[i]);
      tb_note($sformatf("%s: %0d reads, COUNTER[11] %0d", when, u_host.apb_accesses - accesses_before,
                        value));
      if (error_count != errors_before)
        tb_error($sformatf("%s: %0d registers differ from the map", when, error_count - errors_before));
    endtask

    // Every register is read after the first reset, then after a reset in mid-traffic that
    // follows writes, commits, a lock, completed jobs and an aborted one.
    task test_reset_regs();
      mrb_tbl_desc d;
      mrb_tbl_desc other;
      mrb_job bad;
      logic [31:0] value;
      longint unsigned start;
      longint version;
      bit slverr;
      bit seen;
      int cycles;
      start_block();
      check_reset_map("first reset", cycle);

      // state away from reset
      u_host.reg_write(u_host.RegIrqMask, 32'h7);
      make_table(3, TbFmtFp32, 64, 4096, 0, d);
      make_table(63, TbFmtBf16, 128, 1024, 0, other);
      u_host.tbl_load(63, other, version);
      setup_queues(4);
      for (int q = 0; q < 3; q++) u_host.job(random_job(q, 3, d, 20, 8));
      bad = random_job(3, 3, d, 12, 4);
      bad.oor = TbOorAbort;
      bad.add_bag({longint'(d.rows)});
      u_host.job(bad);
      drain();
      check_completion_counts();
      u_host.lock_command(40, 77, 1, slverr, cycles);
      u_host.wait_lock_status(0, 2000, seen);
      if (slverr || !seen) tb_error("lock of table 40 row 77 not acknowledged");
      u_host.reg_read(u_host.RegErrSummary, value);
      if (value != 32'h8) tb_error($sformatf("ERR_SUMMARY reads 0x%0h after the aborted job", value));
      u_host.reg_read(u_host.RegDoneStatus, value);
      if (value != 32'hf) tb_error($sformatf("DONE_STATUS reads 0x%0h after four jobs", value));
      u_host.reg_read(u_host.table_reg(63, u_host.TVersion), value);
      if (value < 2) tb_error($sformatf("table 63 VERSION reads %0d after two commits", value));

      // reset while reads are outstanding
      for (int q = 0; q < 4; q++) u_host.job(random_job(q, 3, d, 100, 12));
      start = cycle;
      while (mem[0].outstanding + mem[1].outstanding == 0 && cycle - start < 10_000) @(posedge clk);
      if (mem[0].outstanding + mem[1].outstanding == 0) tb_error("no read outstanding to cut with the reset");
      apply_reset(urand_range(4, 24));
      start_block();
      check_reset_map("reset in mid-traffic", cycle);

      // the block works normally after it
      make_table(3, TbFmtFp32, 64, 4096, 0, d);
      setup_queues(2);
      for (int q = 0; q < 2; q++) u_host.job(random_job(q, 3, d, 20, 8));
      drain();
      check_completion_counts();
    endtask

    task run_regmap_test(input string name, output bit known);
      known = 1;
      case (name)
        "reset_regs": test_reset_regs();
        default: known = 0;
      endcase
    endtask

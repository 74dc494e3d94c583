  localparam int unsigned CoverRecords = MrbDefaultCfg.dedup_entries;
  localparam int unsigned CoverMshrs = MrbDefaultCfg.mshrs;
  localparam int unsigned CoverBanks = MrbDefaultCfg.cache_banks;

  logic bag_valid;
  bag_ctx_t bag;
  logic job_done_valid;
  job_done_t job_done;
  logic [MaxQueues-1:0] queues_active;
  logic [NumPorts-1:0] read_beat;
  logic [NumPorts-1:0] read_error_mid_burst;
  logic [NumPorts-1:0][1:0] read_error_resp;
  logic commit_meets_fill;
  logic patch_meets_evict;
  logic [NumPorts-1:0] retire_zero;
  logic [NumPorts-1:0] retire_skip;
  longint unsigned last_read_cycle;
  longint unsigned last_commit_ack_cycle;
  longint unsigned last_error_mid_burst_cycle;
  int unsigned edges_since_release;
  logic access_after_reset;
  logic slverr_near_commit;

  assign bag_valid = dut.u_core.bag_valid;
  assign bag = dut.u_core.bag;
  assign job_done_valid = dut.u_core.job_done_valid;
  assign job_done = dut.u_core.job_done;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      read_beat[p] = mem_rsp[p].r_valid && mem_req[p].r_ready;
      read_error_resp[p] = read_beat[p] ? mem_rsp[p].r.resp : AxiRespOkay;
      read_error_mid_burst[p] = read_beat[p] && !mem_rsp[p].r.last && mem_rsp[p].r.resp[1];
      retire_zero[p] = dut.u_core.retire_valid[p] && dut.u_core.retire_ready[p] &&
          dut.u_core.retire[p].kind == RetireZero;
      retire_skip[p] = dut.u_core.retire_valid[p] && dut.u_core.retire_ready[p] &&
          dut.u_core.retire[p].kind == RetireSkip;
    end
  end

  // queues between their first bag and their job record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queues_active <= '0;
    end else begin
      if (bag_valid) queues_active[bag.queue_id] <= 1'b1;
      if (job_done_valid && !(bag_valid && bag.queue_id == job_done.queue_id))
        queues_active[job_done.queue_id] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && read_beat != '0) last_read_cycle = cycle;
    if (rst_n && dut.u_core.commit_ack) last_commit_ack_cycle = cycle;
  end

  // an APB setup phase in the first working cycle, which starts at the third rising edge after the release
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_release = 0;
      access_after_reset <= 1'b0;
    end else begin
      if (edges_since_release < 16) edges_since_release++;
      access_after_reset <= edges_since_release == 4 && apb_req.psel && !apb_req.penable;
    end
  end

  // a SLVERR beat inside a burst within eight cycles of a commit acknowledge, before or after it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slverr_near_commit <= 1'b0;
    end else begin
      logic slverr_mid_burst;
      slverr_mid_burst = 1'b0;
      for (int p = 0; p < NumPorts; p++)
        if (read_error_mid_burst[p] && read_error_resp[p] == AxiRespSlvErr) slverr_mid_burst = 1'b1;
      if (slverr_mid_burst) last_error_mid_burst_cycle = cycle;
      slverr_near_commit <= (slverr_mid_burst && last_commit_ack_cycle != 0 && cycle - last_commit_ack_cycle <= 8) ||
          (dut.u_core.commit_ack && last_error_mid_burst_cycle != 0 && cycle - last_error_mid_burst_cycle <= 8);
    end
  end

  // a commit against fills of the same table, and a row invalidation walking a set with a line in replacement
  always_comb begin
    commit_meets_fill = 1'b0;
    for (int r = 0; r < CoverRecords; r++) begin
      if (dut.u_core.u_cache.u_mshr.record_q[r].state != '0 &&
          dut.u_core.u_cache.u_mshr.record_q[r].key.table_id == dut.u_core.commit_table)
        commit_meets_fill = 1'b1;
    end
    commit_meets_fill = commit_meets_fill && dut.u_core.commit_valid && dut.u_core.commit_ready;
    patch_meets_evict = 1'b0;
    for (int b = 0; b < CoverBanks; b++) begin
      for (int m = 0; m < CoverMshrs; m++) begin
        if (dut.u_core.u_cache.u_inval.s1_valid_q[b] && dut.u_core.u_cache.u_mshr.mshr_q[m].state != '0 &&
            dut.u_core.u_cache.u_mshr.mshr_q[m].set == dut.u_core.u_cache.u_inval.s1_set_q[b])
          patch_meets_evict = 1'b1;
      end
    end
  end

  // traffic
  cov_one_queue :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_done_valid && queues_active == (MaxQueues'(1) << job_done.queue_id));
  cov_sixteen_queues :
  cover property (@(posedge clk) disable iff (!rst_n)
      queues_active == '1);
  cov_port0_reads :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_beat[0]);
  cov_port1_reads :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_beat[1]);

  // lookup bag shapes, one bin per legal dimension in multiples of eight
  covergroup cg_bag;
    cp_dim_eighths : coverpoint bag.dim[9:3] {bins legal[] = {[1 : 64]};}
    cp_row_fmt : coverpoint bag.fmt {
      bins fp32 = {FmtFp32};
      bins bf16 = {FmtBf16};
      bins fp16 = {FmtFp16};
      bins int8 = {FmtInt8};
      bins int4 = {FmtInt4};
    }
    cp_pool : coverpoint bag.pool {
      bins sum = {PoolSum};
      bins mean = {PoolMean};
      bins max = {PoolMax};
      bins wsum = {PoolWsum};
    }
    cp_order : coverpoint bag.order {
      bins arrival = {OrderArrival};
      bins deterministic = {OrderDeterministic};
    }
    cp_out_fmt : coverpoint bag.out_fmt {
      bins fp32 = {OutFp32};
      bins bf16 = {OutBf16};
      bins fp16 = {OutFp16};
    }
    x_pool_order : cross cp_pool, cp_order;
  endgroup

  cg_bag bag_cover = new();

  always @(posedge clk) if (rst_n && bag_valid && !bag.grad) bag_cover.sample();

  cov_empty_bag :
  cover property (@(posedge clk) disable iff (!rst_n)
      bag_valid && !bag.grad && bag.rows == '0);
  cov_empty_bag_mean :
  cover property (@(posedge clk) disable iff (!rst_n)
      bag_valid && !bag.grad && bag.rows == '0 && bag.pool == PoolMean);
  cov_single_row_bag :
  cover property (@(posedge clk) disable iff (!rst_n)
      bag_valid && !bag.grad && bag.rows == entry_count_t'(1));
  cov_max_bag :
  cover property (@(posedge clk) disable iff (!rst_n)
      bag_valid && !bag.grad && bag.rows == entry_count_t'(65_535));

  // errors and range policies
  cov_slverr_mid_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_error_mid_burst != '0 && (read_error_resp[0] == AxiRespSlvErr ||
       read_error_resp[1] == AxiRespSlvErr));
  cov_decerr_mid_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_error_mid_burst != '0 && (read_error_resp[0] == AxiRespDecErr ||
       read_error_resp[1] == AxiRespDecErr));
  cov_err_desc :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_done_valid && job_done.error == ErrDescRead);
  cov_err_offset :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_done_valid && job_done.error == ErrOffsetRead);
  cov_err_index :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_done_valid && job_done.error == ErrIndexRead);
  cov_err_weight :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_done_valid && job_done.error == ErrWeightRead);
  cov_err_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_done_valid && job_done.error == ErrRowRead);
  cov_range_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      retire_zero != '0);
  cov_range_skip :
  cover property (@(posedge clk) disable iff (!rst_n)
      retire_skip != '0);
  cov_range_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_done_valid && job_done.error == ErrIndexRange);

  // resets
  cov_reset_mid_traffic :
  cover property (@(posedge clk) $fell(rst_n) && last_read_cycle != 0 && cycle - last_read_cycle < 16);
  cov_access_after_reset :
  cover property (@(posedge clk) access_after_reset);

  // commits and patches
  cov_commit_running :
  cover property (@(posedge clk) disable iff (!rst_n)
      dut.u_core.commit_ack && queues_active != '0);
  cov_patch_running :
  cover property (@(posedge clk) disable iff (!rst_n)
      dut.u_core.lock_ack && queues_active != '0);
  cov_commit_mshr :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_meets_fill);
  cov_patch_evict :
  cover property (@(posedge clk) disable iff (!rst_n)
      patch_meets_evict);
  cov_slverr_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      slverr_near_commit);
  cov_cache_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
      dut.u_core.count_inc[CntCacheHits] != '0);
  cov_dedup_merge :
  cover property (@(posedge clk) disable iff (!rst_n)
      dut.u_core.count_inc[CntDedupMerges] != '0);

  // queue control
  logic queue_idle_read;

  assign queue_idle_read = apb_req.psel && apb_req.penable && !apb_req.pwrite && apb_rsp.pready === 1'b1 &&
      apb_req.paddr >= 16'h0400 && apb_req.paddr < 16'h0800 && apb_req.paddr[5:0] == 6'h38 && apb_rsp.prdata[0];

  cov_queue_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      queue_idle_read);
  cov_ring_move_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_host.ring_moves_pending != 0);

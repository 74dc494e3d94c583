module mrb_regs
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter bit Train = 1'b0,
    parameter type apb_req_t = mrb_pkg::apb_req_t,
    parameter type apb_rsp_t = mrb_pkg::apb_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input apb_req_t apb_req,
    output apb_rsp_t apb_rsp,
    output logic irq_done,
    output logic irq_error,
    output logic irq_event,
    output queue_cfg_t [MaxQueues-1:0] queue_cfg,
    output ring_idx_t [MaxQueues-1:0] queue_producer,
    input ring_idx_t [MaxQueues-1:0] queue_consumer,
    output logic [MaxQueues-1:0] queue_intake_hold,
    input logic [MaxQueues-1:0] queue_busy,
    output logic stage_valid,
    output table_t stage_table,
    output tbl_desc_t stage_desc,
    output logic commit_valid,
    output table_t commit_table,
    input logic commit_ready,
    input logic commit_ack,
    input table_t commit_ack_table,
    input version_t commit_version,
    output table_t info_table,
    input version_t info_version,
    input version_t info_retired,
    input tbl_desc_t info_desc,
    input logic retire_event,
    output logic lock_cmd_valid,
    output lock_cmd_t lock_cmd,
    input logic lock_cmd_ready,
    input logic lock_cmd_full,
    input logic lock_ack,
    input logic release_ack,
    input logic job_done_valid,
    input job_done_t job_done,
    input logic [NumCounters-1:0][1:0] count_inc
);

  localparam int unsigned NumQueues = Cfg.num_queues;
  localparam int unsigned NumTables = Cfg.num_tables;
  localparam int unsigned NumEvents = 4;
  localparam int unsigned QueueIndexLsb = $clog2(QueueStride);
  localparam int unsigned QueueBlockLsb = QueueIndexLsb + QueueWidth;
  localparam int unsigned TableIndexLsb = $clog2(TableStride);
  localparam int unsigned TableBlockLsb = TableIndexLsb + TableWidth;
  localparam int unsigned CountIndexWidth = $clog2(NumCounters);
  localparam int unsigned CountBlockLsb = CountIndexWidth + 2;
  localparam logic [31:0] HwConfig = {
    8'(NumPorts), 8'(Cfg.num_queues), 8'(Cfg.num_tables), 7'd0, Train
  };

  typedef enum logic [4:0] {
    WrNone,
    WrIrqMask,
    WrEventStatus,
    WrDoneStatus,
    WrStageBaseLo,
    WrStageBaseHi,
    WrStageRows,
    WrStageShape,
    WrStageStride,
    WrStageWrite,
    WrCommit,
    WrLockRow,
    WrLockCmd,
    WrQueue
  } write_kind_e;

  typedef enum logic [1:0] {
    EvRetire  = 2'd0,
    EvCommit  = 2'd1,
    EvLock    = 2'd2,
    EvRelease = 2'd3
  } event_e;

  // global registers
  logic [2:0] irq_mask_q;
  logic [NumEvents-1:0] event_q;
  logic [NumQueues-1:0] done_q;
  logic [31:0] stage_base_lo_q;
  logic [15:0] stage_base_hi_q;
  row_t stage_rows_q;
  dim_t stage_dim_q;
  logic [2:0] stage_fmt_q;
  stride_t stage_stride_q;
  logic commit_done_q;
  table_t commit_ack_table_q;
  version_t commit_version_q;
  row_t lock_row_q;
  logic lock_acked_q;
  logic release_acked_q;
  logic lock_busy_q;
  logic lock_full_q;
  logic [NumCounters-1:0][31:0] counter_q;
  logic irq_done_q;
  logic irq_error_q;
  logic irq_event_q;

  // per queue registers
  logic [31:0] queue_value;
  logic queue_mapped;
  logic queue_writable;

  // transfer state, captured in the setup phase
  logic decoded_q;
  write_kind_e write_kind_q;
  queue_t write_queue_q;
  logic [7:0] write_offset_q;
  logic error_q;
  logic [31:0] rdata_q;
  logic table_wait_q;
  table_t info_table_q;
  logic [TableIndexLsb-1:0] info_table_offset_q;
  logic stage_valid_q;
  table_t stage_table_q;
  logic commit_valid_q;
  table_t commit_table_q;
  logic lock_valid_q;
  lock_cmd_t lock_cmd_q;

  logic [ApbAddrWidth-1:0] addr;
  logic [31:0] wdata;
  logic setup;
  logic access;
  logic decode;
  logic ready;
  logic complete;
  logic write_fire;
  logic commit_fire;
  logic lock_fire;
  logic lock_refused;

  // address decode
  queue_t addr_queue;
  logic [7:0] queue_offset;
  table_t addr_table;
  logic [7:0] table_offset;
  logic [CountIndexWidth-1:0] addr_counter;
  logic queue_block;
  logic table_block;
  logic counter_block;
  logic [31:0] read_value;
  logic read_mapped;
  logic read_table;
  write_kind_e write_kind;
  logic write_error;
  logic [31:0] table_value;

  // status
  logic [NumQueues-1:0] err_summary;
  logic [2:0] irq_status;
  logic [NumEvents-1:0] event_set;
  logic [NumQueues-1:0] done_set;

  // protection attributes are accepted and ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] unused_pprot;
  assign unused_pprot = apb_req.pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  assign addr = apb_req.paddr;
  assign wdata = apb_req.pwdata;
  assign setup = apb_req.psel && !apb_req.penable;
  assign access = apb_req.psel && apb_req.penable;

  // An access phase that found no decoded setup, because the setup came while in reset, is
  // decoded then and completes a cycle later. A unit command waits for its ready, a table read
  // for its registered data.
  assign decode = setup || (access && !decoded_q);
  assign ready = decoded_q && !table_wait_q && !(commit_valid_q && !commit_ready) &&
      !(lock_valid_q && !lock_cmd_ready);
  assign complete = access && ready;
  assign write_fire = complete && write_kind_q != WrNone;
  assign commit_fire = commit_valid_q && commit_ready;
  assign lock_fire = lock_valid_q && lock_cmd_ready;
  assign lock_refused = lock_fire && lock_cmd_full;

  assign addr_queue = addr[QueueIndexLsb+:QueueWidth];
  assign queue_offset = 8'(addr[QueueIndexLsb-1:0]);
  assign addr_table = addr[TableIndexLsb+:TableWidth];
  assign table_offset = 8'(addr[TableIndexLsb-1:0]);
  assign addr_counter = addr[2+:CountIndexWidth];
  assign queue_block = addr[ApbAddrWidth-1:QueueBlockLsb] == RegQueueBase[ApbAddrWidth-1:QueueBlockLsb] &&
      32'(addr_queue) < NumQueues;
  assign table_block = addr[ApbAddrWidth-1:TableBlockLsb] == RegTableBase[ApbAddrWidth-1:TableBlockLsb] &&
      32'(addr_table) < NumTables;
  assign counter_block = addr[ApbAddrWidth-1:CountBlockLsb] == RegCountBase[ApbAddrWidth-1:CountBlockLsb] &&
      addr[1:0] == 2'b00 && 32'(addr_counter) < NumCounters;

  assign irq_status = {event_q != '0, err_summary != '0, done_q != '0};

  // read data and write kind
  always_comb begin
    read_value  = '0;
    read_mapped = 1'b0;
    read_table  = 1'b0;
    write_kind  = WrNone;
    if (queue_block) begin
      read_value  = queue_value;
      read_mapped = queue_mapped;
      write_kind  = queue_writable ? WrQueue : WrNone;
    end else if (table_block) begin
      read_table  = table_offset[1:0] == 2'b00 && table_offset <= TStride;
      read_mapped = read_table;
    end else if (counter_block) begin
      read_mapped = 1'b1;
      read_value  = counter_q[addr_counter];
    end else begin
      read_mapped = 1'b1;
      unique case (addr)
        RegId: read_value = IdValue;
        RegHwConfig: read_value = HwConfig;
        RegIrqStatus: read_value = 32'(irq_status);
        RegIrqMask: begin
          read_value = 32'(irq_mask_q);
          write_kind = WrIrqMask;
        end
        RegEventStatus: begin
          read_value = 32'(event_q);
          write_kind = WrEventStatus;
        end
        RegDoneStatus: begin
          read_value = 32'(done_q);
          write_kind = WrDoneStatus;
        end
        RegErrSummary: read_value = 32'(err_summary);
        RegStageBaseLo: begin
          read_value = stage_base_lo_q;
          write_kind = WrStageBaseLo;
        end
        RegStageBaseHi: begin
          read_value = 32'(stage_base_hi_q);
          write_kind = WrStageBaseHi;
        end
        RegStageRows: begin
          read_value = stage_rows_q;
          write_kind = WrStageRows;
        end
        RegStageShape: begin
          read_value = {13'd0, stage_fmt_q, 6'd0, stage_dim_q};
          write_kind = WrStageShape;
        end
        RegStageStride: begin
          read_value = 32'(stage_stride_q);
          write_kind = WrStageStride;
        end
        RegStageWrite: write_kind = WrStageWrite;
        RegCommit: write_kind = WrCommit;
        RegCommitStatus: read_value = {18'd0, commit_ack_table_q, 7'd0, commit_done_q};
        RegCommitVersion: read_value = commit_version_q;
        RegLockRow: begin
          read_value = lock_row_q;
          write_kind = WrLockRow;
        end
        RegLockCmd: write_kind = WrLockCmd;
        RegLockStatus:
        read_value = {28'd0, lock_full_q, lock_busy_q, release_acked_q, lock_acked_q};
        default: read_mapped = 1'b0;
      endcase
    end
  end

  // strobes, table numbers and lock operations are checked before the access phase
  always_comb begin
    write_error = write_kind == WrNone || apb_req.pstrb != 4'b1111;
    if ((write_kind == WrStageWrite || write_kind == WrCommit || write_kind == WrLockCmd) &&
        32'(wdata[TableWidth-1:0]) >= NumTables) begin
      write_error = 1'b1;
    end
    if (write_kind == WrLockCmd && wdata[9:8] != LockOpLock && wdata[9:8] != LockOpRelease) begin
      write_error = 1'b1;
    end
  end

  // active descriptor fields of the addressed table
  always_comb begin
    table_value = '0;
    unique case (8'(info_table_offset_q))
      TVersion: table_value = info_version;
      TRetired: table_value = info_retired;
      TBaseLo: table_value = info_desc.base[31:0];
      TBaseHi: table_value = 32'(info_desc.base[AddrWidth-1:32]);
      TRows: table_value = info_desc.rows;
      TShape: table_value = {13'd0, info_desc.fmt, 6'd0, info_desc.dim};
      TStride: table_value = 32'(info_desc.stride);
      default: table_value = '0;
    endcase
  end

  // transfer control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoded_q <= 1'b0;
      write_kind_q <= WrNone;
      write_queue_q <= '0;
      write_offset_q <= '0;
      error_q <= 1'b0;
      rdata_q <= '0;
      table_wait_q <= 1'b0;
      info_table_q <= '0;
      info_table_offset_q <= '0;
      commit_valid_q <= 1'b0;
      commit_table_q <= '0;
      lock_valid_q <= 1'b0;
      lock_cmd_q <= '0;
    end else begin
      if (decode) begin
        decoded_q <= 1'b1;
        write_kind_q <= apb_req.pwrite && !write_error ? write_kind : WrNone;
        write_queue_q <= addr_queue;
        write_offset_q <= queue_offset;
        error_q <= apb_req.pwrite ? write_error : !read_mapped;
        rdata_q <= apb_req.pwrite || !read_mapped ? '0 : read_value;
        table_wait_q <= !apb_req.pwrite && read_table;
        if (!apb_req.pwrite && read_table) begin
          info_table_q <= addr_table;
          info_table_offset_q <= addr[TableIndexLsb-1:0];
        end
        if (apb_req.pwrite && !write_error && write_kind == WrCommit) begin
          commit_valid_q <= 1'b1;
          commit_table_q <= wdata[TableWidth-1:0];
        end
        if (apb_req.pwrite && !write_error && write_kind == WrLockCmd) begin
          lock_valid_q <= 1'b1;
          lock_cmd_q.op <= lock_op_e'(wdata[9:8]);
          lock_cmd_q.table_id <= wdata[TableWidth-1:0];
          lock_cmd_q.row <= lock_row_q;
        end
      end else begin
        if (table_wait_q) begin
          table_wait_q <= 1'b0;
          rdata_q <= table_value;
        end
        if (commit_fire) commit_valid_q <= 1'b0;
        if (lock_fire) lock_valid_q <= 1'b0;
        if (complete) begin
          decoded_q <= 1'b0;
          write_kind_q <= WrNone;
          error_q <= 1'b0;
          rdata_q <= '0;
        end
      end
    end
  end

  assign apb_rsp.prdata  = rdata_q;
  assign apb_rsp.pready  = ready;
  assign apb_rsp.pslverr = (error_q || lock_refused) && access;

  // staging and the unit commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_base_lo_q <= '0;
      stage_base_hi_q <= '0;
      stage_rows_q <= '0;
      stage_dim_q <= '0;
      stage_fmt_q <= '0;
      stage_stride_q <= '0;
      stage_valid_q <= 1'b0;
      stage_table_q <= '0;
      lock_row_q <= '0;
      irq_mask_q <= '0;
    end else begin
      stage_valid_q <= write_fire && write_kind_q == WrStageWrite;
      if (write_fire) begin
        unique case (write_kind_q)
          WrIrqMask: irq_mask_q <= wdata[2:0];
          WrStageBaseLo: stage_base_lo_q <= wdata;
          WrStageBaseHi: stage_base_hi_q <= wdata[15:0];
          WrStageRows: stage_rows_q <= wdata;
          WrStageShape: begin
            stage_dim_q <= wdata[9:0];
            stage_fmt_q <= wdata[18:16];
          end
          WrStageStride: stage_stride_q <= wdata[15:0];
          WrStageWrite: stage_table_q <= wdata[TableWidth-1:0];
          WrLockRow: lock_row_q <= wdata;
          default: ;
        endcase
      end
    end
  end

  assign stage_valid = stage_valid_q;
  assign stage_table = stage_table_q;
  assign stage_desc.base = {stage_base_hi_q, stage_base_lo_q[31:6], 6'd0};
  assign stage_desc.rows = stage_rows_q;
  assign stage_desc.dim = stage_dim_q;
  assign stage_desc.fmt = row_fmt_e'(stage_fmt_q);
  assign stage_desc.stride = stage_stride_q;
  assign commit_valid = commit_valid_q;
  assign commit_table = commit_table_q;
  assign lock_cmd_valid = lock_valid_q;
  assign lock_cmd = lock_cmd_q;
  // the descriptor is read from a RAM a cycle after its address, so the setup phase addresses it
  assign info_table = decode ? addr_table : info_table_q;

  // event, done and acknowledge status, a set wins over a clear in the same cycle
  always_comb begin
    event_set = '0;
    event_set[EvRetire] = retire_event;
    event_set[EvCommit] = commit_ack;
    event_set[EvLock] = lock_ack;
    event_set[EvRelease] = release_ack;
    done_set = '0;
    for (int q = 0; q < NumQueues; q++) begin
      done_set[q] = job_done_valid && job_done.queue_id == queue_t'(q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
      done_q <= '0;
      commit_done_q <= 1'b0;
      commit_ack_table_q <= '0;
      commit_version_q <= '0;
      lock_acked_q <= 1'b0;
      release_acked_q <= 1'b0;
      lock_busy_q <= 1'b0;
      lock_full_q <= 1'b0;
    end else begin
      event_q <= (write_fire && write_kind_q == WrEventStatus ?
          event_q & ~wdata[NumEvents-1:0] : event_q) | event_set;
      done_q <= (write_fire && write_kind_q == WrDoneStatus ?
          done_q & ~wdata[NumQueues-1:0] : done_q) | done_set;

      if (commit_ack) begin
        commit_done_q <= 1'b1;
        commit_ack_table_q <= commit_ack_table;
        commit_version_q <= commit_version;
      end else if (commit_fire) begin
        commit_done_q <= 1'b0;
      end

      if (lock_ack) lock_acked_q <= 1'b1;
      else if (lock_fire) lock_acked_q <= 1'b0;
      if (release_ack) release_acked_q <= 1'b1;
      else if (lock_fire) release_acked_q <= 1'b0;
      if (lock_fire && !lock_cmd_full) lock_busy_q <= 1'b1;
      else if (lock_ack || release_ack) lock_busy_q <= 1'b0;
      if (lock_fire) lock_full_q <= lock_cmd_full;
    end
  end

  // performance counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        counter_q[i] <= counter_q[i] + 32'(count_inc[i]);
      end
    end
  end

  mrb_regs_queue #(
      .Cfg  (Cfg),
      .Train(Train)
  ) u_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .read_queue       (addr_queue),
      .read_offset      (queue_offset),
      .read_value       (queue_value),
      .read_mapped      (queue_mapped),
      .write_allowed    (queue_writable),
      .write_valid      (write_fire && write_kind_q == WrQueue),
      .write_queue      (write_queue_q),
      .write_offset     (write_offset_q),
      .wdata            (wdata),
      .done_set         (done_set),
      .done_error       (job_done.error),
      .done_bad_bag     (job_done.first_bad_bag),
      .done_tag         (job_done.tag),
      .err_summary      (err_summary),
      .queue_cfg        (queue_cfg),
      .queue_producer   (queue_producer),
      .queue_consumer   (queue_consumer),
      .queue_intake_hold(queue_intake_hold),
      .queue_busy       (queue_busy)
  );

  // level interrupts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_done_q  <= 1'b0;
      irq_error_q <= 1'b0;
      irq_event_q <= 1'b0;
    end else begin
      irq_done_q  <= irq_status[0] && irq_mask_q[0];
      irq_error_q <= irq_status[1] && irq_mask_q[1];
      irq_event_q <= irq_status[2] && irq_mask_q[2];
    end
  end

  assign irq_done  = irq_done_q;
  assign irq_error = irq_error_q;
  assign irq_event = irq_event_q;

`ifndef SYNTHESIS
  logic commit_held;
  logic lock_held;
  logic access_held;

  assign commit_held = commit_valid && !commit_ready;
  assign lock_held   = lock_cmd_valid && !lock_cmd_ready;
  assign access_held = access && !apb_rsp.pready;

  mrb_regs_commit_held :
  assert property (@(posedge clk) disable iff (!rst_n) commit_held |=> commit_valid);
  mrb_regs_commit_stable :
  assert property (@(posedge clk) disable iff (!rst_n) commit_held |=> $stable(commit_table));
  mrb_regs_lock_held :
  assert property (@(posedge clk) disable iff (!rst_n) lock_held |=> lock_cmd_valid);
  mrb_regs_lock_stable :
  assert property (@(posedge clk) disable iff (!rst_n) lock_held |=> $stable(lock_cmd));
  mrb_regs_commit_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> access);
  mrb_regs_lock_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) lock_cmd_valid |-> access);
  mrb_regs_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_valid && lock_cmd_valid));
  mrb_regs_access_held :
  assert property (@(posedge clk) disable iff (!rst_n) access_held |=> access);
  mrb_regs_address_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access_held |=> $stable(apb_req.paddr));
  mrb_regs_stage_table :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> 32'(stage_table) < NumTables);
  mrb_regs_slverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_rsp.pslverr |-> access);
`endif

endmodule

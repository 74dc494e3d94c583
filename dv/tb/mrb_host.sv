module mrb_host
  import mrb_pkg::*;
  import mrb_tb_pkg::*;
  import mrb_mem_pkg::*;
  import mrb_ref_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    output apb_req_t apb_req,
    input  apb_rsp_t apb_rsp,
    input  logic     irq_done,
    input  logic     irq_error,
    input  logic     irq_event
);

  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegHwConfig = 16'h0004;
  localparam logic [15:0] RegIrqStatus = 16'h0010;
  localparam logic [15:0] RegIrqMask = 16'h0014;
  localparam logic [15:0] RegEventStatus = 16'h0018;
  localparam logic [15:0] RegDoneStatus = 16'h001c;
  localparam logic [15:0] RegErrSummary = 16'h0020;
  localparam logic [15:0] RegStageBaseLo = 16'h0100;
  localparam logic [15:0] RegStageBaseHi = 16'h0104;
  localparam logic [15:0] RegStageRows = 16'h0108;
  localparam logic [15:0] RegStageShape = 16'h010c;
  localparam logic [15:0] RegStageStride = 16'h0110;
  localparam logic [15:0] RegStageWrite = 16'h0114;
  localparam logic [15:0] RegCommit = 16'h0118;
  localparam logic [15:0] RegCommitStatus = 16'h011c;
  localparam logic [15:0] RegCommitVersion = 16'h0120;
  localparam logic [15:0] RegLockRow = 16'h0140;
  localparam logic [15:0] RegLockCmd = 16'h0144;
  localparam logic [15:0] RegLockStatus = 16'h0148;
  localparam logic [15:0] RegCounter = 16'h0200;
  localparam logic [15:0] QueueBase = 16'h0400;
  localparam logic [15:0] TableBase = 16'h1000;

  localparam logic [15:0] QRingBaseLo = 16'h00;
  localparam logic [15:0] QRingBaseHi = 16'h04;
  localparam logic [15:0] QRingSize = 16'h08;
  localparam logic [15:0] QDoorbell = 16'h0c;
  localparam logic [15:0] QConsumer = 16'h10;
  localparam logic [15:0] QConfig = 16'h14;
  localparam logic [15:0] QCplCount = 16'h18;
  localparam logic [15:0] QErrStatus = 16'h1c;
  localparam logic [15:0] QErrBag = 16'h20;
  localparam logic [15:0] QErrTag = 16'h24;
  localparam logic [15:0] QCplBaseLo = 16'h28;
  localparam logic [15:0] QCplBaseHi = 16'h2c;
  localparam logic [15:0] QCplProducer = 16'h30;
  localparam logic [15:0] QCplConsumer = 16'h34;
  localparam logic [15:0] QStatus = 16'h38;

  localparam logic [15:0] TVersion = 16'h00;
  localparam logic [15:0] TRetired = 16'h04;
  localparam logic [15:0] TBaseLo = 16'h08;
  localparam logic [15:0] TRows = 16'h10;
  localparam logic [15:0] TShape = 16'h14;

  localparam int CommitLimit = 64;
  localparam int PollLimit = 400000;

  mrb_mem_store store;
  mrb_ref_model model;
  mrb_scoreboard sb;

  bit apb_busy;
  int wait_limit = 2000;
  int apb_accesses;
  longint unsigned last_apb_cycle;
  longint unsigned heap = 64'h0010_0000_0000;
  longint unsigned ring_base[16];
  int ring_log2[16];
  bit [15:0] producer[16];
  int commit_worst;
  int reset_epoch;

  // training variant: completion rings and gradient jobs
  bit train;
  mrb_mem_scoreboard msb;
  longint unsigned cpl_base[16];
  bit [15:0] cpl_consumed[16];
  bit auto_consume[16];
  bit grad_as_patch;

  // rings moved with descriptors pending in them
  int ring_moves_pending;

  // where the next job's offsets array goes, when a test places it (0 lets the heap choose)
  longint unsigned next_off_addr;

  function automatic logic [15:0] queue_reg(int q, logic [15:0] offset);
    return QueueBase + 16'(q * 'h40) + offset;
  endfunction

  function automatic logic [15:0] table_reg(int t, logic [15:0] offset);
    return TableBase + 16'(t * 'h20) + offset;
  endfunction

  function automatic void init(mrb_ref_model m, mrb_scoreboard s);
    store = mrb_mem_store::get();
    model = m;
    sb = s;
  endfunction

  function automatic void init_train(mrb_mem_scoreboard s);
    train = 1;
    msb = s;
    model.train = 1;
    foreach (auto_consume[q]) auto_consume[q] = 1;
  endfunction

  function automatic void reset_state();
    apb_req <= '0;
    apb_busy = 0;
    reset_epoch++;
    foreach (producer[q]) producer[q] = 0;
    foreach (cpl_consumed[q]) cpl_consumed[q] = 0;
  endfunction

  initial apb_req = '0;

  // PREADY low in reset and at the first two edges after the release
  int release_edges;
  bit pready_reported;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) release_edges = 0;
    else if (release_edges < 3) release_edges++;
    if (release_edges == 3) pready_reported = 0;
    if (!power_up && release_edges < 3 && apb_rsp.pready !== 1'b0 && !pready_reported) begin
      tb_error($sformatf("PREADY %b %s", apb_rsp.pready, release_edges == 0 ? "during reset" :
                         $sformatf("at edge %0d after the reset release", release_edges)));
      pready_reported = 1;
    end
  end

  // APB4 master
  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                            input bit start_now = 0);
    apb_req_t req;
    int waits = 0;
    int epoch = reset_epoch;
    rdata = '0;
    slverr = 0;

    // an access asked for before a reset is dropped, and one cut by a reset never drives the bus
    // again, because reset_state has already released it and another access may own it by now
    while (apb_busy) @(posedge clk);
    if (epoch != reset_epoch) return;
    apb_busy = 1;
    if (!start_now) begin
      @(posedge clk);
      if (epoch != reset_epoch) return;
    end
    req = '0;
    req.paddr = addr;
    req.psel = 1;
    req.pwrite = write;
    req.pwdata = write ? wdata : 32'h0;
    req.pstrb = write ? strb : 4'h0;
    apb_req <= req;
    @(posedge clk);
    if (epoch != reset_epoch) return;
    req.penable = 1;
    apb_req <= req;
    do begin
      @(posedge clk);
      if (epoch != reset_epoch) return;
      if ($isunknown(apb_rsp.pready)) tb_error($sformatf("PREADY unknown at 0x%0h", addr));
      if (++waits > wait_limit) begin
        tb_fatal($sformatf("APB %s at 0x%0h waited %0d cycles", write ? "write" : "read", addr, waits));
        break;
      end
    end while (apb_rsp.pready !== 1'b1);
    rdata = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    if (!write && !slverr && $isunknown(rdata)) tb_error($sformatf("PRDATA unknown at 0x%0h", addr));
    apb_req <= '0;
    apb_accesses++;
    last_apb_cycle = cycle;
    apb_busy = 0;
  endtask

  // Present a write while the block is in reset and hold its access phase until the first edge after the
  // release, where it is withdrawn unanswered. The block must take none of it.
  task automatic write_in_reset(input logic [15:0] addr, input logic [31:0] data);
    apb_req_t req = '0;
    if (rst_n !== 1'b0) begin
      tb_error("write_in_reset called outside reset");
      return;
    end
    apb_busy = 1;
    req.paddr = addr;
    req.psel = 1;
    req.pwrite = 1;
    req.pwdata = data;
    req.pstrb = 4'hf;
    @(posedge clk);
    apb_req <= req;
    @(posedge clk);
    req.penable = 1;
    apb_req <= req;
    if (rst_n !== 1'b1) @(posedge rst_n);
    @(posedge clk);
    apb_req <= '0;
    apb_busy = 0;
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data, input bit start_now = 0);
    logic [31:0] unused;
    bit slverr;
    apb_access(1, addr, data, 4'hf, unused, slverr, start_now);
    if (slverr) tb_error($sformatf("PSLVERR on write of 0x%0h to 0x%0h", data, addr));
    // the driver places a completion ring of the same size whenever it sizes a job ring
    if (train && addr >= QueueBase && addr < QueueBase + 16'h400 && addr[5:0] == QRingSize[5:0])
      cpl_setup(int'((addr - QueueBase) >> 6), data > 12 ? 12 : int'(data));
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data, input bit start_now = 0);
    bit slverr;
    apb_access(0, addr, 32'h0, 4'h0, data, slverr, start_now);
    if (slverr) tb_error($sformatf("PSLVERR on read of 0x%0h", addr));
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] value, input logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    if (train && addr == RegHwConfig) value[0] = 1'b1;
    if ((data & mask) !== (value & mask))
      tb_error($sformatf("register 0x%0h reads 0x%0h, expected 0x%0h (mask 0x%0h)", addr, data, value, mask));
  endtask

  // memory placement
  function automatic longint unsigned alloc(longint unsigned bytes, int align);
    longint unsigned addr = (heap + 63) & ~64'h3f;
    addr += (align < 64) ? align * ($urandom % (64 / align)) : 0;
    heap = addr + bytes + 64;
    return addr;
  endfunction

  // tables
  task automatic tbl_stage(input int t, input mrb_tbl_desc d);
    reg_write(RegStageBaseLo, d.base[31:0]);
    reg_write(RegStageBaseHi, {16'h0, d.base[47:32]});
    reg_write(RegStageRows, d.rows[31:0]);
    reg_write(RegStageShape, (32'(d.fmt) << 16) | 32'(d.dim));
    reg_write(RegStageStride, 32'(d.stride));
    reg_write(RegStageWrite, 32'(t));
    model.stage(t, d);
  endtask

  task automatic tbl_commit(input int t, output longint version);
    logic [31:0] data;
    longint unsigned start;
    longint expected;
    int elapsed;
    reg_write(RegEventStatus, 32'h2);
    expected = model.commit_written(t);
    reg_write(RegCommit, 32'(t));
    start = cycle;
    do begin
      reg_read(RegEventStatus, data);
    end while (!data[1] && cycle - start < PollLimit);
    elapsed = int'(cycle - start);
    if (elapsed > commit_worst) commit_worst = elapsed;
    // the poll read itself takes up to three cycles after the acknowledge
    if (elapsed > CommitLimit + 3) tb_error($sformatf("table %0d commit acknowledged after %0d cycles", t, elapsed));
    reg_read(RegCommitStatus, data);
    if (!data[0] || data[13:8] != 6'(t)) tb_error($sformatf("COMMIT_STATUS 0x%0h after commit of table %0d", data, t));
    reg_read(RegCommitVersion, data);
    version = longint'(data);
    model.commit_acked(t, version);
    if (version != expected) tb_error($sformatf("commit of table %0d gave version %0d, expected %0d", t, version, expected));
    expect_reg(table_reg(t, TVersion), 32'(version));
  endtask

  task automatic tbl_load(input int t, input mrb_tbl_desc d, output longint version);
    tbl_stage(t, d);
    tbl_commit(t, version);
  endtask

  // row patch under a row lock
  task automatic row_patch(input int t, input longint unsigned row, input bit [7:0] data[]);
    mrb_patch patch = new();
    mrb_tbl_desc d = model.active(t);
    logic [31:0] status;
    longint unsigned start;
    patch.addr = d.row_addr(row);
    patch.new_data = data;
    patch.old_data = new[data.size()];
    foreach (data[i]) patch.old_data[i] = store.read_byte(patch.addr + i);
    patch.lock_cycle = cycle;
    model.patches.push_back(patch);

    reg_write(RegEventStatus, 32'hc);
    reg_write(RegLockRow, row[31:0]);
    reg_write(RegLockCmd, 32'h100 | 32'(t));
    start = cycle;
    do reg_read(RegEventStatus, status); while (!status[2] && cycle - start < PollLimit);
    if (!status[2]) tb_error($sformatf("no lock acknowledge for table %0d row %0d", t, row));
    expect_reg(RegLockStatus, 32'h1, 32'h1);

    for (longint v = 0; v <= model.latest(t); v++)
      if (model.versions[t][v].valid())
        void'(store.add_watch(model.versions[t][v].row_addr(row), row_beat_count(d.fmt, d.dim) * 64,
                              $sformatf("locked row %0d of table %0d", row, t)));
    foreach (data[i]) store.write_byte(patch.addr + i, data[i]);
    repeat (urand_range(0, 50)) @(posedge clk);
    store.drop_watches();

    reg_write(RegLockRow, row[31:0]);
    reg_write(RegLockCmd, 32'h200 | 32'(t));
    start = cycle;
    do reg_read(RegEventStatus, status); while (!status[3] && cycle - start < PollLimit);
    if (!status[3]) tb_error($sformatf("no release acknowledge for table %0d row %0d", t, row));
    expect_reg(RegLockStatus, 32'h2, 32'h2);
    patch.release_cycle = cycle;
    patch.released = 1;
  endtask

  // queues
  task automatic queue_setup(input int q, input int log2_entries, input int level = 0, input int weight = 1,
                             input int cap = 0);
    ring_log2[q] = log2_entries;
    ring_base[q] = alloc(128 << log2_entries, 128);
    ring_base[q] = (ring_base[q] + 127) & ~64'h7f;
    heap = ring_base[q] + (128 << log2_entries) + 64;
    reg_write(queue_reg(q, QRingBaseLo), ring_base[q][31:0]);
    reg_write(queue_reg(q, QRingBaseHi), {16'h0, ring_base[q][47:32]});
    reg_write(queue_reg(q, QRingSize), 32'(log2_entries));
    reg_write(queue_reg(q, QConfig), 32'h1 | (32'(level) << 2) | (32'(weight) << 8) | (32'(cap) << 16));
  endtask

  task automatic cpl_setup(input int q, input int log2_entries);
    cpl_base[q] = alloc(64 << log2_entries, 64);
    heap = cpl_base[q] + (64 << log2_entries) + 64;
    reg_write(queue_reg(q, QCplBaseLo), cpl_base[q][31:0]);
    reg_write(queue_reg(q, QCplBaseHi), {16'h0, cpl_base[q][47:32]});
    store.add_window(cpl_base[q], 1 << log2_entries, 64, 64, $sformatf("completion ring %0d", q));
    msb.cpl_base[q] = cpl_base[q];
    msb.cpl_log2[q] = log2_entries;
    msb.cpl_set[q] = 1;
  endtask

  // software side of the completion rings: records are read from memory, then CPL_CONSUMER advances
  task automatic cpl_service();
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) continue;
      for (int q = 0; q < 16; q++)
        if (auto_consume[q] && msb.cpl_set[q] && 16'(msb.jobs_done[q]) != cpl_consumed[q]) consume_records(q);
    end
  endtask

  task automatic consume_records(input int q, input int limit = 1 << 16);
    logic [31:0] value;
    int epoch = reset_epoch;
    int ready;
    reg_read(queue_reg(q, QCplProducer), value);
    if (epoch != reset_epoch) return;
    ready = int'(16'(value[15:0] - cpl_consumed[q]));
    if (ready > int'(16'(msb.jobs_done[q]) - cpl_consumed[q]))
      tb_error($sformatf("queue %0d CPL_PRODUCER %0d with %0d record writes answered", q, value[15:0], msb.jobs_done[q]));
    if (ready > limit) ready = limit;
    for (int i = 0; i < ready; i++) begin
      int n = msb.records_taken[q];
      bit [15:0] index = cpl_consumed[q] + 16'(i);
      longint unsigned slot = cpl_base[q] + 64 * longint'(index % (1 << ring_log2[q]));
      if (n < msb.records[q].size() && msb.record_ok[q][n]) begin
        bit [511:0] line = store.read_line(slot);
        if (line != msb.records[q][n]) tb_error($sformatf("queue %0d record %0d at 0x%0h differs from the one written", q, index, slot));
      end
      msb.records_taken[q]++;
    end
    if (ready == 0) return;
    cpl_consumed[q] += 16'(ready);
    reg_write(queue_reg(q, QCplConsumer), 32'(cpl_consumed[q]));
  endtask

  task automatic queue_pause(input int q, input bit pause, input int level = 0, input int weight = 1);
    reg_write(queue_reg(q, QConfig), 32'h1 | (32'(pause) << 1) | (32'(level) << 2) | (32'(weight) << 8));
  endtask

  task automatic queue_config(input int q, input bit enable, input int level = 0, input int weight = 1,
                              input int cap = 0);
    reg_write(queue_reg(q, QConfig), 32'(enable) | (32'(level) << 2) | (32'(weight) << 8) | (32'(cap) << 16));
  endtask

  task automatic wait_idle(input int q, input longint unsigned limit, output bit idle);
    logic [31:0] value;
    longint unsigned start = cycle;
    do reg_read(queue_reg(q, QStatus), value); while (!value[0] && cycle - start < limit);
    idle = value[0];
  endtask

  // Move a disabled queue's ring to new memory of 2^log2_entries entries. The pending descriptors are copied
  // to the slots that their ring indices take in the new ring.
  task automatic ring_move(input int q, input int log2_entries, output longint unsigned old_base);
    logic [31:0] consumer;
    longint unsigned base;
    int pending;
    reg_read(queue_reg(q, QConsumer), consumer);
    pending = int'(16'(producer[q] - consumer[15:0]));
    if (pending > (1 << log2_entries))
      tb_error($sformatf("queue %0d: %0d descriptors pending do not fit a ring of %0d", q, pending, 1 << log2_entries));
    base = alloc((128 << log2_entries) + 128, 128);
    base = (base + 127) & ~64'h7f;
    heap = base + (128 << log2_entries) + 64;
    for (int k = 0; k < pending; k++) begin
      bit [15:0] index = consumer[15:0] + 16'(k);
      longint unsigned from = ring_base[q] + longint'(index % (1 << ring_log2[q])) * 128;
      longint unsigned to = base + longint'(index % (1 << log2_entries)) * 128;
      for (int i = 0; i < 128; i += 4) store.write32(to + i, store.read32(from + i));
    end
    old_base = ring_base[q];
    ring_base[q] = base;
    ring_log2[q] = log2_entries;
    reg_write(queue_reg(q, QRingBaseLo), base[31:0]);
    reg_write(queue_reg(q, QRingBaseHi), {16'h0, base[47:32]});
    reg_write(queue_reg(q, QRingSize), 32'(log2_entries));
    if (pending != 0) ring_moves_pending++;
  endtask

  // one LOCK_CMD write, with its PSLVERR and the cycles from its setup phase to its completion
  task automatic lock_command(input int t, input longint unsigned row, input int op, output bit slverr,
                              output int cycles);
    logic [31:0] unused;
    longint unsigned start;
    reg_write(RegLockRow, row[31:0]);
    start = cycle;
    apb_access(1, RegLockCmd, (32'(op) << 8) | 32'(t), 4'hf, unused, slverr);
    cycles = int'(cycle - start);
  endtask

  task automatic wait_lock_status(input int bit_index, input longint unsigned limit, output bit seen);
    logic [31:0] value;
    longint unsigned start = cycle;
    do reg_read(RegLockStatus, value); while (!value[bit_index] && cycle - start < limit);
    seen = value[bit_index];
  endtask

  // job arrays, descriptor and doorbell
  task automatic job_place(input mrb_job j, input bit check_space = 1);
    int q = j.queue;
    int off_size = j.off64 ? 8 : 4;
    int idx_size = j.idx64 ? 8 : 4;
    longint unsigned slot;
    logic [31:0] consumer;

    if (next_off_addr != 0) begin
      j.off_addr = next_off_addr;
      next_off_addr = 0;
    end else j.off_addr = alloc(j.offsets.size() * off_size, off_size);
    foreach (j.offsets[i])
      if (j.off64) store.write64(j.off_addr + 8 * i, j.offsets[i]);
      else store.write32(j.off_addr + 4 * i, j.offsets[i][31:0]);
    j.idx_addr = alloc(j.indices.size() * idx_size + 8, idx_size);
    foreach (j.indices[i])
      if (j.idx64) store.write64(j.idx_addr + 8 * i, j.indices[i]);
      else store.write32(j.idx_addr + 4 * i, j.indices[i][31:0]);
    j.wgt_addr = alloc(j.weights.size() * 4 + 8, 4);
    foreach (j.weights[i]) store.write32(j.wgt_addr + 4 * i, j.weights[i]);
    if (train && j.op == 1) place_output(j);

    // ring space
    while (check_space) begin
      reg_read(queue_reg(q, QConsumer), consumer);
      if (16'(producer[q] - consumer[15:0]) < 16'(1 << ring_log2[q])) break;
      repeat (50) @(posedge clk);
    end
    j.ring_index = producer[q];
    slot = ring_base[q] + longint'(producer[q] % (1 << ring_log2[q])) * 128;
    j.desc_addr = slot;
    for (int i = 0; i < 128; i += 4) store.write32(slot + i, 32'h0);
    store.write32(slot + 0, j.ctrl());
    store.write32(slot + 4, 32'(j.num_bags()));
    store.write32(slot + 8, j.tag);
    store.write64(slot + 16, j.off_addr);
    store.write64(slot + 24, j.idx_addr);
    store.write64(slot + 32, j.wgt_addr);
    store.write64(slot + 40, j.out_addr);
  endtask

  // output array with a write window over each vector's bytes and none over its padding
  function automatic void place_output(mrb_job j, mrb_tbl_desc desc = null);
    mrb_tbl_desc d = desc != null ? desc : model.active(j.table_id);
    longint unsigned stride;
    if (j.out_addr != 0) return;
    // a job on a descriptor that is not valid may write one vector of 8 elements from output
    if (!d.valid()) begin
      j.out_addr = alloc(64 * j.num_bags() + 64, 64);
      store.add_window(j.out_addr, 1, 64, 8 * out_bytes(j.out_fmt),
                       $sformatf("first vector of queue %0d tag 0x%0h", j.queue, j.tag));
      return;
    end
    stride = j.out_stride(d.dim);
    j.out_addr = alloc(stride * j.num_bags() + 64, 64);
    store.add_window(j.out_addr, j.num_bags(), stride, d.dim * out_bytes(j.out_fmt),
                     $sformatf("output of queue %0d tag 0x%0h", j.queue, j.tag));
  endfunction

  // gradient job: segments in CSR form, rows, gradient vectors and Adagrad state
  task automatic grad_job(input mrb_job j, input bit start_now = 0);
    mrb_tbl_desc d = model.active(j.table_id);
    int dim = d.valid() ? d.dim : 8;
    longint unsigned grad_stride = longint'((4 * dim + 63) / 64 * 64);
    longint vectors = 0;
    int row_bytes = d.valid() ? row_size(d.fmt, d.dim) : 0;
    int elem = j.idx64 ? 8 : 4;
    j.op = 2;
    j.grad_dim = dim;
    foreach (j.indices[i]) if (j.indices[i] + 1 > vectors) vectors = j.indices[i] + 1;
    if (j.grad_addr == 0) begin
      j.grad_addr = alloc(grad_stride * longint'(vectors) + 64, 64);
      void'(store.add_region(j.grad_addr, vectors, int'(grad_stride), dim, TbFmtFp32, 0, {$urandom, $urandom}));
    end
    j.rows_addr = alloc(j.seg_rows.size() * elem + 8, elem);
    foreach (j.seg_rows[s])
      if (j.idx64) store.write64(j.rows_addr + 8 * s, j.seg_rows[s]);
      else store.write32(j.rows_addr + 4 * s, j.seg_rows[s][31:0]);
    if (j.state_addr == 0) begin
      j.state_addr = alloc(4 * (d.rows + 1), 4);
      heap = (heap + 4095) & ~64'hfff;
    end
    foreach (j.seg_rows[s]) begin
      longint row = j.seg_rows[s];
      longint unsigned word = j.state_addr + 4 * longint'(row);
      if (j.optimizer != 1 || !d.valid() || row < 0 || longint'(row) >= longint'(d.rows)) continue;
      if (!model.state_image.exists(word) && !store.lines.exists(word >> 6))
        store.write32(word, {1'b0, 8'(127 + urand_range(-6, 1)), 23'($urandom)});
    end
    job_place(j);
    store.write32(j.desc_addr + 48, j.lr);
    store.write32(j.desc_addr + 52, j.eps);
    store.write32(j.desc_addr + 56, j.seed);
    store.write64(j.desc_addr + 64, j.grad_addr);
    store.write64(j.desc_addr + 72, j.rows_addr);
    store.write64(j.desc_addr + 80, j.state_addr);
    j.min_version = model.acked[j.table_id];
    j.doorbell_cycle = cycle;
    if (j.fields_valid(1) && d.valid() && d.fmt < TbFmtInt8) begin
      model.plan_grad(j, model.versions[j.table_id][j.min_version]);
      foreach (j.plan.status[s])
        if (!(j.plan.status[s] inside {SegSkip, SegAfterStop})) begin
          store.add_row_window(j.plan.row_addr[s], row_bytes);
          if (j.optimizer == 1) store.add_row_window(j.plan.state_addr[s], 4);
        end
      if (grad_as_patch)
        foreach (j.plan.status[s])
          if (j.plan.status[s] == SegUpdate) begin
            mrb_patch patch = new();
            patch.addr = j.plan.row_addr[s];
            patch.old_data = j.plan.old_row[s];
            patch.new_data = j.plan.new_row[s];
            patch.lock_cycle = cycle;
            model.patches.push_back(patch);
            j.grad_patches.push_back(patch);
          end
    end
    sb.expect_job(j);
    producer[j.queue]++;
    reg_write(queue_reg(j.queue, QDoorbell), 32'(producer[j.queue]), start_now);
  endtask

  task automatic job(input mrb_job j, input bit start_now = 0);
    job_place(j);
    j.min_version = model.acked[j.table_id];
    j.doorbell_cycle = cycle;
    sb.expect_job(j);
    producer[j.queue]++;
    reg_write(queue_reg(j.queue, QDoorbell), 32'(producer[j.queue]), start_now);
  endtask

  // status
  task automatic read_counter(input int i, output logic [31:0] value);
    reg_read(RegCounter + 16'(4 * i), value);
  endtask

  task automatic read_error(input int q, output logic [31:0] code, output logic [31:0] bag, output logic [31:0] tag);
    reg_read(queue_reg(q, QErrStatus), code);
    reg_read(queue_reg(q, QErrBag), bag);
    reg_read(queue_reg(q, QErrTag), tag);
  endtask

  task automatic clear_error(input int q);
    reg_write(queue_reg(q, QErrStatus), 32'h0);
  endtask

  task automatic wait_jobs(input longint unsigned limit);
    longint unsigned start = cycle;
    while (sb.outstanding() != 0 && cycle - start < limit) @(posedge clk);
    if (sb.outstanding() != 0) tb_error($sformatf("%0d jobs still pending after %0d cycles", sb.outstanding(), limit));
  endtask

endmodule

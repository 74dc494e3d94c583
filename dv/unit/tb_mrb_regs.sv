module tb_mrb_regs;
  import mrb_pkg::*;

  function automatic mrb_cfg_t make_cfg();
    mrb_cfg_t cfg;
    cfg = MrbDefaultCfg;
    cfg.num_tables = 48;
    cfg.num_queues = 12;
    return cfg;
  endfunction

  localparam mrb_cfg_t Cfg = make_cfg();
  localparam int NumQ = Cfg.num_queues;
  localparam int NumT = Cfg.num_tables;
  localparam bit Train = 1'b1;
  localparam int MaxCycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq_done;
  logic irq_error;
  logic irq_event;
  queue_cfg_t [MaxQueues-1:0] queue_cfg;
  ring_idx_t [MaxQueues-1:0] queue_producer;
  ring_idx_t [MaxQueues-1:0] queue_consumer;
  logic [MaxQueues-1:0] queue_intake_hold;
  logic [MaxQueues-1:0] queue_busy;
  logic stage_valid;
  table_t stage_table;
  tbl_desc_t stage_desc;
  logic commit_valid;
  table_t commit_table;
  logic commit_ready;
  logic commit_ack;
  table_t commit_ack_table;
  version_t commit_version;
  table_t info_table;
  version_t info_version;
  version_t info_retired;
  tbl_desc_t info_desc;
  logic retire_event;
  logic lock_cmd_valid;
  lock_cmd_t lock_cmd;
  logic lock_cmd_ready;
  logic lock_cmd_full;
  logic lock_ack;
  logic release_ack;
  logic job_done_valid;
  job_done_t job_done;
  logic [NumCounters-1:0][1:0] count_inc;

  mrb_regs #(
      .Cfg  (Cfg),
      .Train(Train)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_req         (apb_req),
      .apb_rsp         (apb_rsp),
      .irq_done        (irq_done),
      .irq_error       (irq_error),
      .irq_event       (irq_event),
      .queue_cfg       (queue_cfg),
      .queue_producer  (queue_producer),
      .queue_consumer  (queue_consumer),
      .queue_intake_hold(queue_intake_hold),
      .queue_busy      (queue_busy),
      .stage_valid     (stage_valid),
      .stage_table     (stage_table),
      .stage_desc      (stage_desc),
      .commit_valid    (commit_valid),
      .commit_table    (commit_table),
      .commit_ready    (commit_ready),
      .commit_ack      (commit_ack),
      .commit_ack_table(commit_ack_table),
      .commit_version  (commit_version),
      .info_table      (info_table),
      .info_version    (info_version),
      .info_retired    (info_retired),
      .info_desc       (info_desc),
      .retire_event    (retire_event),
      .lock_cmd_valid  (lock_cmd_valid),
      .lock_cmd        (lock_cmd),
      .lock_cmd_ready  (lock_cmd_ready),
      .lock_cmd_full   (lock_cmd_full),
      .lock_ack        (lock_ack),
      .release_ack     (release_ack),
      .job_done_valid  (job_done_valid),
      .job_done        (job_done),
      .count_inc       (count_inc)
  );

  always #5 clk = ~clk;

  // table state seen through the info port
  version_t tb_version[MaxTables];
  version_t tb_retired[MaxTables];
  tbl_desc_t tb_desc[MaxTables];

  assign info_version = tb_version[info_table];
  assign info_retired = tb_retired[info_table];
  assign info_desc = tb_desc[info_table];

  int errors = 0;
  int cycle = 0;
  int seed = 1;

  // one generator shared by every process, so that +seed alone sets the run
  logic [31:0] rng_state = 32'h1234_5679;

  function automatic logic [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rnd_range(input int unsigned a, input int unsigned b = 0);
    int unsigned low;
    int unsigned high;
    low  = a < b ? a : b;
    high = a < b ? b : a;
    return low + rnd() % (high - low + 1);
  endfunction

  function automatic tbl_desc_t random_desc();
    logic [159:0] bits;
    bits = {rnd(), rnd(), rnd(), rnd(), rnd()};
    return bits[$bits(tbl_desc_t)-1:0];
  endfunction

  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // reference model state
  logic [2:0] m_mask;
  logic [3:0] m_event;
  logic [15:0] m_done;
  logic [31:0] m_stage_lo;
  logic [31:0] m_stage_hi;
  logic [31:0] m_stage_rows;
  logic [31:0] m_stage_shape;
  logic [31:0] m_stage_stride;
  logic m_commit_done;
  logic [5:0] m_commit_ack_table;
  logic [31:0] m_commit_version;
  logic [31:0] m_lock_row;
  logic m_lock_ack;
  logic m_release_ack;
  logic m_busy;
  logic m_full;
  logic [31:0] m_counter[NumCounters];
  logic [31:0] m_ring_lo[MaxQueues];
  logic [31:0] m_ring_hi[MaxQueues];
  logic [31:0] m_ring_size[MaxQueues];
  logic [31:0] m_doorbell[MaxQueues];
  logic [31:0] m_config[MaxQueues];
  logic [31:0] m_cpl_count[MaxQueues];
  logic [7:0] m_err[MaxQueues];
  logic [31:0] m_err_bag[MaxQueues];
  logic [31:0] m_err_tag[MaxQueues];
  logic [31:0] m_cpl_lo[MaxQueues];
  logic [31:0] m_cpl_hi[MaxQueues];
  logic [15:0] m_cpl_producer[MaxQueues];
  logic [15:0] m_cpl_consumer[MaxQueues];
  logic [MaxQueues-1:0] m_idle;
  logic [15:0] m_seen_consumer[MaxQueues];
  int n_holds;
  int n_step_holds;
  int n_jump_holds;
  logic [2:0] m_irq;

  // transfer in progress, as the model sees it
  bit x_active;
  bit x_write;
  bit x_ok;
  bit x_table;
  bit x_table_sampled;
  bit x_commit;
  bit x_lock;
  logic [15:0] x_addr;
  logic [31:0] x_data;
  logic [31:0] x_expect;
  logic [5:0] x_cmd_table;
  logic [1:0] x_cmd_op;
  logic [31:0] x_cmd_row;
  bit m_stage_due;
  logic [5:0] m_stage_due_table;
  tbl_desc_t m_stage_due_desc;

  // coverage of the interesting cases
  int n_reads, n_writes, n_slverr, n_commit_waits, n_lock_waits, n_table_reads, n_races;
  int n_refused;
  int n_idle_reads;

  task automatic model_reset();
    m_mask = '0;
    m_event = '0;
    m_done = '0;
    m_stage_lo = '0;
    m_stage_hi = '0;
    m_stage_rows = '0;
    m_stage_shape = '0;
    m_stage_stride = '0;
    m_commit_done = 1'b0;
    m_commit_ack_table = '0;
    m_commit_version = '0;
    m_lock_row = '0;
    m_lock_ack = 1'b0;
    m_release_ack = 1'b0;
    m_busy = 1'b0;
    m_full = 1'b0;
    for (int i = 0; i < NumCounters; i++) m_counter[i] = '0;
    for (int q = 0; q < MaxQueues; q++) begin
      m_ring_lo[q] = '0;
      m_ring_hi[q] = '0;
      m_ring_size[q] = '0;
      m_doorbell[q] = '0;
      m_config[q] = '0;
      m_cpl_count[q] = '0;
      m_err[q] = '0;
      m_err_bag[q] = 32'hffff_ffff;
      m_err_tag[q] = '0;
      m_cpl_lo[q] = '0;
      m_cpl_hi[q] = '0;
      m_cpl_producer[q] = '0;
      m_cpl_consumer[q] = '0;
      m_seen_consumer[q] = '0;
    end
    m_irq = '0;
    m_idle = '0;
    x_active = 1'b0;
    m_stage_due = 1'b0;
  endtask

  function automatic logic [15:0] err_summary();
    logic [15:0] s;
    s = '0;
    for (int q = 0; q < NumQ; q++) s[q] = m_err[q] != 0;
    return s;
  endfunction

  function automatic logic [2:0] irq_status();
    return {m_event != 0, err_summary() != 0, m_done != 0};
  endfunction

  // register map as the specification gives it
  task automatic model_read(input logic [15:0] a, output bit mapped, output logic [31:0] v,
                            output bit is_table);
    int unsigned ai;
    int unsigned q;
    int unsigned off;
    ai = 32'(a);
    mapped = 1'b0;
    v = '0;
    is_table = 1'b0;
    if (ai % 4 != 0) return;
    if (ai >= 'h400 && ai < 'h400 + NumQ * 'h40) begin
      q = (ai - 'h400) / 'h40;
      off = (ai - 'h400) % 'h40;
      mapped = 1'b1;
      case (off)
        'h00: v = m_ring_lo[q];
        'h04: v = m_ring_hi[q] & 32'hffff;
        'h08: v = m_ring_size[q];
        'h0c: v = m_doorbell[q] & 32'hffff;
        'h10: v = 32'(queue_consumer[q]);
        'h14: v = m_config[q] & 32'h00ff_ff0f;
        'h18: v = m_cpl_count[q];
        'h1c: v = 32'(m_err[q]);
        'h20: v = m_err_bag[q];
        'h24: v = m_err_tag[q];
        'h28: v = m_cpl_lo[q];
        'h2c: v = m_cpl_hi[q] & 32'hffff;
        'h30: v = Train ? 32'(m_cpl_producer[q]) : 32'd0;
        'h34: v = Train ? 32'(m_cpl_consumer[q]) : 32'd0;
        'h38: v = 32'(m_idle[q]);
        default: mapped = 1'b0;
      endcase
    end else if (ai >= 'h1000 && ai < 'h1000 + NumT * 'h20) begin
      off = (ai - 'h1000) % 'h20;
      mapped = off <= 'h18;
      is_table = mapped;
    end else if (ai >= 'h200 && ai < 'h200 + 4 * NumCounters) begin
      mapped = 1'b1;
      v = m_counter[(ai-'h200)/4];
    end else begin
      mapped = 1'b1;
      case (ai)
        'h0000: v = 32'h4d52_4231;
        'h0004: v = {8'd2, 8'(NumQ), 8'(NumT), 7'd0, Train};
        'h0010: v = 32'(irq_status());
        'h0014: v = 32'(m_mask);
        'h0018: v = 32'(m_event);
        'h001c: v = 32'(m_done);
        'h0020: v = 32'(err_summary());
        'h0100: v = m_stage_lo;
        'h0104: v = m_stage_hi & 32'hffff;
        'h0108: v = m_stage_rows;
        'h010c: v = m_stage_shape & 32'h0007_03ff;
        'h0110: v = m_stage_stride & 32'hffff;
        'h0114, 'h0118, 'h0144: v = '0;
        'h011c: v = {18'd0, m_commit_ack_table, 7'd0, m_commit_done};
        'h0120: v = m_commit_version;
        'h0140: v = m_lock_row;
        'h0148: v = {28'd0, m_full, m_busy, m_release_ack, m_lock_ack};
        default: mapped = 1'b0;
      endcase
    end
  endtask

  function automatic logic [31:0] table_read(input logic [15:0] a);
    int unsigned t;
    int unsigned off;
    t   = (32'(a) - 'h1000) / 'h20;
    off = (32'(a) - 'h1000) % 'h20;
    case (off)
      'h00: return tb_version[t];
      'h04: return tb_retired[t];
      'h08: return tb_desc[t].base[31:0];
      'h0c: return 32'(tb_desc[t].base[47:32]);
      'h10: return tb_desc[t].rows;
      'h14: return {13'd0, tb_desc[t].fmt, 6'd0, tb_desc[t].dim};
      'h18: return 32'(tb_desc[t].stride);
      default: return '0;
    endcase
  endfunction

  function automatic bit write_allowed(input logic [15:0] a, input logic [31:0] d,
                                       input logic [3:0] strb);
    int unsigned ai;
    int unsigned off;
    ai = 32'(a);
    if (strb != 4'b1111) return 1'b0;
    if (ai >= 'h400 && ai < 'h400 + NumQ * 'h40 && ai % 4 == 0) begin
      off = (ai - 'h400) % 'h40;
      return off inside {'h00, 'h04, 'h08, 'h0c, 'h14, 'h1c, 'h28, 'h2c, 'h34};
    end
    case (ai)
      'h0014, 'h0018, 'h001c, 'h0100, 'h0104, 'h0108, 'h010c, 'h0110, 'h0140: return 1'b1;
      'h0114, 'h0118: return 32'(d[5:0]) < NumT;
      'h0144: return 32'(d[5:0]) < NumT && (d[9:8] == 2'd1 || d[9:8] == 2'd2);
      default: return 1'b0;
    endcase
  endfunction

  function automatic tbl_desc_t staged_desc();
    tbl_desc_t desc;
    desc.base = {m_stage_hi[15:0], m_stage_lo[31:6], 6'd0};
    desc.rows = m_stage_rows;
    desc.dim = m_stage_shape[9:0];
    desc.fmt = row_fmt_e'(m_stage_shape[18:16]);
    desc.stride = m_stage_stride[15:0];
    return desc;
  endfunction

  task automatic apply_write(input logic [15:0] a, input logic [31:0] d, output bit err_clear,
                             output int err_queue);
    int unsigned ai;
    int unsigned q;
    int unsigned off;
    ai = 32'(a);
    err_clear = 1'b0;
    err_queue = 0;
    if (ai >= 'h400 && ai < 'h800) begin
      q   = (ai - 'h400) / 'h40;
      off = (ai - 'h400) % 'h40;
      case (off)
        'h00: m_ring_lo[q] = d;
        'h04: m_ring_hi[q] = d;
        'h08: m_ring_size[q] = d > 12 ? 12 : d & 32'hf;
        'h0c: m_doorbell[q] = d;
        'h14: m_config[q] = d;
        'h1c: begin
          err_clear = 1'b1;
          err_queue = int'(q);
        end
        'h28: m_cpl_lo[q] = d;
        'h2c: m_cpl_hi[q] = d;
        'h34: if (Train) m_cpl_consumer[q] = d[15:0];
        default: ;
      endcase
      return;
    end
    case (ai)
      'h0014:  m_mask = d[2:0];
      'h0018:  m_event = m_event & ~d[3:0];
      'h001c:  m_done = m_done & ~d[15:0];
      'h0100:  m_stage_lo = d;
      'h0104:  m_stage_hi = d;
      'h0108:  m_stage_rows = d;
      'h010c:  m_stage_shape = d;
      'h0110:  m_stage_stride = d;
      'h0114: begin
        m_stage_due = 1'b1;
        m_stage_due_table = d[5:0];
        m_stage_due_desc = staged_desc();
      end
      'h0140:  m_lock_row = d;
      default: ;
    endcase
  endtask

  // model and checks, on every rising edge
  always @(posedge clk) begin
    cycle++;
    // the simulation starts in reset with no falling edge, so the first edge is the one that
    // clears the random initial state
    if (!rst_n) begin
      if (cycle > 1) begin
        if (apb_rsp.pready) fail("PREADY high in reset");
        if (commit_valid || lock_cmd_valid || stage_valid) fail("command valid in reset");
        if (irq_done || irq_error || irq_event) fail("interrupt in reset");
      end
      model_reset();
    end else begin
      bit setup;
      bit access;
      bit late;
      bit exp_ready;
      bit commit_fire;
      bit lock_fire;
      bit lock_refused;
      bit err_clear;
      int err_queue;
      logic [MaxQueues-1:0] idle_next;

      // A queue reads idle a cycle after it is disabled, the scheduler reports it free and every
      // job taken from its ring has completed.
      idle_next = '0;
      for (int q = 0; q < NumQ; q++) begin
        idle_next[q] = !m_config[q][0] && !queue_busy[q] && queue_consumer[q] == m_cpl_count[q][15:0];
      end

      setup  = apb_req.psel && !apb_req.penable;
      access = apb_req.psel && apb_req.penable;

      // Job intake stops once every completion entry is taken. The hold is exact while the
      // consumer stays or steps by one, and is asserted for a cycle after any other change.
      for (int q = 0; q < NumQ; q++) begin
        logic [15:0] taken;
        bit hold;
        bit step;
        bit jump;
        taken = queue_consumer[q] - m_cpl_consumer[q];
        hold  = Train && 32'(taken) >= (32'd1 << m_ring_size[q]);
        step  = queue_consumer[q] == m_seen_consumer[q] + 16'd1;
        jump  = queue_consumer[q] != m_seen_consumer[q] && !step;
        if (queue_intake_hold[q] != (hold || Train && jump)) begin
          fail($sformatf(
               "queue %0d intake hold %0b expected %0b (consumer %h, last cycle %h)",
               q,
               queue_intake_hold[q],
               hold || Train && jump,
               queue_consumer[q],
               m_seen_consumer[q]
               ));
        end
        if (hold && !jump) n_holds++;
        if (hold && step) n_step_holds++;
        if (!hold && jump) n_jump_holds++;
        m_seen_consumer[q] = queue_consumer[q];
      end

      // outputs that follow the register state
      if ({irq_event, irq_error, irq_done} != m_irq) begin
        fail($sformatf("irq %b expected %b", {irq_event, irq_error, irq_done}, m_irq));
      end
      for (int q = 0; q < MaxQueues; q++) begin
        queue_cfg_t c;
        c = '0;
        c.enable = m_config[q][0];
        c.pause = m_config[q][1];
        c.priority_level = m_config[q][3:2];
        c.weight = m_config[q][15:8];
        c.slot_cap = m_config[q][23:16];
        c.ring_log2 = m_ring_size[q][3:0];
        c.ring_base = {m_ring_hi[q][15:0], m_ring_lo[q][31:7], 7'd0};
        c.cpl_base = {m_cpl_hi[q][15:0], m_cpl_lo[q][31:6], 6'd0};
        if (queue_cfg[q] != c) fail($sformatf("queue_cfg[%0d] %h expected %h", q, queue_cfg[q], c));
        if (queue_producer[q] != m_doorbell[q][15:0]) fail($sformatf("queue_producer[%0d]", q));
      end

      // staging pulse
      if (stage_valid != m_stage_due) begin
        fail($sformatf("stage_valid %b expected %b", stage_valid, m_stage_due));
      end else if (stage_valid && (stage_table != m_stage_due_table ||
                                   stage_desc != m_stage_due_desc)) begin
        fail("stage payload");
      end
      m_stage_due = 1'b0;

      // unit commands and wait states
      commit_fire = 1'b0;
      lock_fire   = 1'b0;
      lock_refused = 1'b0;
      if (commit_valid != (x_active && x_commit && access)) fail("commit_valid");
      if (lock_cmd_valid != (x_active && x_lock && access)) fail("lock_cmd_valid");
      if (access && x_active) begin
        exp_ready = 1'b1;
        if (x_commit) begin
          if (commit_table != x_cmd_table) fail("commit_table");
          exp_ready   = commit_ready;
          commit_fire = commit_ready;
          if (!commit_ready) n_commit_waits++;
        end
        if (x_lock) begin
          if (lock_cmd.op != lock_op_e'(x_cmd_op) || lock_cmd.table_id != x_cmd_table ||
              lock_cmd.row != x_cmd_row) begin
            fail("lock_cmd payload");
          end
          exp_ready = lock_cmd_ready;
          lock_fire = lock_cmd_ready;
          lock_refused = lock_cmd_ready && lock_cmd_full;
          if (!lock_cmd_ready) n_lock_waits++;
        end
        if (x_table && !x_table_sampled) begin
          // one wait state is allowed, data is taken from the table in that cycle
          if (info_table != table_t'((32'(x_addr) - 'h1000) / 'h20)) fail("info_table");
          x_expect = table_read(x_addr);
          x_table_sampled = 1'b1;
          if (!apb_rsp.pready) exp_ready = 1'b0;
        end
        if (apb_rsp.pready != exp_ready) begin
          fail($sformatf("pready %b expected %b at %h", apb_rsp.pready, exp_ready, x_addr));
        end
      end

      // interrupts are registered from the state before this edge
      m_irq = irq_status() & m_mask;

      // completion
      err_clear = 1'b0;
      err_queue = 0;
      if (access && x_active && apb_rsp.pready) begin
        if (lock_refused) n_refused++;
        if (apb_rsp.pslverr != (!x_ok || lock_refused)) begin
          fail($sformatf("pslverr %b at %h write %b", apb_rsp.pslverr, x_addr, x_write));
        end
        if (!x_ok) n_slverr++;
        if (!x_write && apb_rsp.prdata != (x_ok ? x_expect : 32'd0)) begin
          fail($sformatf("read %h = %h expected %h", x_addr, apb_rsp.prdata, x_expect));
        end
        if (x_write && x_ok) apply_write(x_addr, x_data, err_clear, err_queue);
        if (x_write) n_writes++;
        else n_reads++;
        if (x_table) n_table_reads++;
        if (!x_write && x_ok && x_addr >= 16'h0400 && x_addr < 16'h0800 && x_addr[5:0] == 6'h38 &&
            x_expect == 32'd1) begin
          n_idle_reads++;
        end
        x_active = 1'b0;
      end

      // setup phase, read data is taken here. An access phase whose setup fell in reset is
      // taken as its setup and must wait a cycle.
      if (setup || late) begin
        bit mapped;
        x_active = 1'b1;
        x_write = apb_req.pwrite;
        x_addr = apb_req.paddr;
        x_data = apb_req.pwdata;
        x_table_sampled = 1'b0;
        model_read(x_addr, mapped, x_expect, x_table);
        x_ok = x_write ? write_allowed(x_addr, x_data, apb_req.pstrb) : mapped;
        if (x_write || !x_ok) x_table = 1'b0;
        x_commit = x_write && x_ok && x_addr == 16'h0118;
        x_lock = x_write && x_ok && x_addr == 16'h0144;
        x_cmd_table = x_data[5:0];
        x_cmd_op = x_data[9:8];
        x_cmd_row = m_lock_row;
      end

      // acknowledges and events, a set wins over a clear
      if (commit_fire) m_commit_done = 1'b0;
      if (commit_ack) begin
        m_commit_done = 1'b1;
        m_commit_ack_table = commit_ack_table;
        m_commit_version = commit_version;
      end
      if (lock_fire) begin
        m_lock_ack = 1'b0;
        m_release_ack = 1'b0;
      end
      if (lock_ack || release_ack) m_busy = 1'b0;
      if (lock_fire && !lock_refused) m_busy = 1'b1;
      if (lock_fire) m_full = lock_refused;
      if (lock_ack) m_lock_ack = 1'b1;
      if (release_ack) m_release_ack = 1'b1;
      m_event = m_event | {release_ack, lock_ack, commit_ack, retire_event};
      if (err_clear) begin
        m_err[err_queue] = '0;
        m_err_bag[err_queue] = 32'hffff_ffff;
        m_err_tag[err_queue] = '0;
      end
      if (job_done_valid && 32'(job_done.queue_id) < NumQ) begin
        m_done[job_done.queue_id] = 1'b1;
        m_cpl_count[job_done.queue_id] = m_cpl_count[job_done.queue_id] + 1;
        if (Train) m_cpl_producer[job_done.queue_id] = m_cpl_producer[job_done.queue_id] + 1;
        if (job_done.error != ErrNone && m_err[job_done.queue_id] == 0) begin
          m_err[job_done.queue_id] = job_done.error;
          m_err_bag[job_done.queue_id] = job_done.first_bad_bag;
          m_err_tag[job_done.queue_id] = job_done.tag;
        end
        if (err_clear && err_queue == int'(job_done.queue_id)) n_races++;
      end
      for (int i = 0; i < NumCounters; i++) m_counter[i] = m_counter[i] + 32'(count_inc[i]);
      m_idle = idle_next;
    end
  end

  // unit side stimulus, driven on the falling edge
  bit random_events = 1'b0;
  bit table_busy;
  int commit_ready_pct = 50;
  int lock_ready_pct = 50;

  always @(negedge clk) begin
    table_busy = x_active && x_table;
    if (random_events) begin
      commit_ready <= rnd_range(99) < commit_ready_pct;
      lock_cmd_ready <= rnd_range(99) < lock_ready_pct;
      lock_cmd_full <= rnd_range(3) == 0;
      commit_ack <= rnd_range(99) < 5;
      commit_ack_table <= table_t'(rnd());
      commit_version <= rnd();
      retire_event <= rnd_range(99) < 3;
      lock_ack <= rnd_range(99) < 4;
      release_ack <= rnd_range(99) < 4;
      job_done_valid <= rnd_range(99) < 10;
      job_done.queue_id <= queue_t'(rnd());
      job_done.error <= rnd_range(2) == 0 ? err_code_e'(rnd_range(11)) : ErrNone;
      job_done.first_bad_bag <= rnd();
      job_done.tag <= rnd();
      for (int i = 0; i < NumCounters; i++) count_inc[i] <= 2'(rnd());
      if (rnd_range(9) == 0) queue_consumer[rnd_range(MaxQueues-1)] <= ring_idx_t'(rnd());
      // steps of one, as the scheduler takes jobs
      if (rnd_range(2) == 0) begin
        int q;
        q = rnd_range(MaxQueues - 1);
        queue_consumer[q] <= queue_consumer[q] + 1'b1;
      end
      // a consumer that meets the completion count lets a disabled queue read idle
      if (rnd_range(4) == 0) begin
        int q;
        q = rnd_range(MaxQueues - 1);
        queue_consumer[q] <= m_cpl_count[q][15:0];
      end
      for (int q = 0; q < MaxQueues; q++) begin
        if (rnd_range(19) == 0) queue_busy[q] <= rnd_range(2) == 0;
      end
      if (!table_busy && rnd_range(9) == 0) begin
        int t;
        t = rnd_range(MaxTables - 1);
        tb_version[t] <= rnd();
        tb_retired[t] <= rnd();
        tb_desc[t] <= random_desc();
      end
    end
  end

  task automatic quiet_events();
    commit_ready <= 1'b1;
    lock_cmd_ready <= 1'b1;
    lock_cmd_full <= 1'b0;
    commit_ack <= 1'b0;
    retire_event <= 1'b0;
    lock_ack <= 1'b0;
    release_ack <= 1'b0;
    job_done_valid <= 1'b0;
    count_inc <= '0;
    queue_busy <= '0;
  endtask

  // APB driver
  task automatic apb_xfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                          output int waits);
    waits = 0;
    rdata = '0;
    err   = 1'b0;
    @(negedge clk);
    if (!rst_n) return;
    apb_req.psel <= 1'b1;
    apb_req.penable <= 1'b0;
    apb_req.pwrite <= write;
    apb_req.paddr <= addr;
    apb_req.pwdata <= data;
    apb_req.pstrb <= strb;
    apb_req.pprot <= 3'(rnd());
    @(negedge clk);
    if (!rst_n) begin
      apb_req.psel <= 1'b0;
      return;
    end
    apb_req.penable <= 1'b1;
    forever begin
      @(posedge clk);
      if (!rst_n) break;
      if (apb_rsp.pready) begin
        rdata = apb_rsp.prdata;
        err   = apb_rsp.pslverr;
        break;
      end
      waits++;
    end
    #1;
    apb_req.psel <= 1'b0;
    apb_req.penable <= 1'b0;
  endtask

  task automatic apb_idle(input int cycles);
    @(negedge clk);
    apb_req.psel <= 1'b0;
    apb_req.penable <= 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb_xfer(1'b1, addr, data, 4'hf, rdata, err, waits);
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] rdata);
    bit err;
    int waits;
    apb_xfer(1'b0, addr, '0, 4'hf, rdata, err, waits);
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] value);
    logic [31:0] rdata;
    rd(addr, rdata);
    if (rdata !== value) fail($sformatf("directed read %h = %h expected %h", addr, rdata, value));
  endtask

  // addresses the random traffic draws from
  logic [15:0] reg_list[$];
  logic [15:0] command_list[$] = '{16'h0114, 16'h0118, 16'h011c, 16'h0140, 16'h0144, 16'h0148};

  task automatic build_reg_list();
    reg_list = {
      16'h0000,
      16'h0004,
      16'h0010,
      16'h0014,
      16'h0018,
      16'h001c,
      16'h0020,
      16'h0100,
      16'h0104,
      16'h0108,
      16'h010c,
      16'h0110,
      16'h0114,
      16'h0118,
      16'h011c,
      16'h0120,
      16'h0140,
      16'h0144,
      16'h0148
    };
    for (int i = 0; i < NumCounters; i++) reg_list.push_back(16'(32'h200 + 4 * i));
    for (int q = 0; q < MaxQueues; q++) begin
      for (int off = 0; off < 'h40; off += 4) reg_list.push_back(16'(32'h400 + q * 'h40 + off));
    end
  endtask

  function automatic logic [15:0] random_addr();
    int pick;
    pick = rnd_range(99);
    if (pick < 10) return command_list[rnd_range(command_list.size()-1)];
    if (pick < 75) return reg_list[rnd_range(reg_list.size()-1)];
    if (pick < 87) return 16'(32'h1000 + 4 * rnd_range(MaxTables * 8 - 1));
    if (pick < 95) return 16'(rnd_range(16'h1fff) & 16'hfffc);
    return 16'(rnd());
  endfunction

  function automatic logic [31:0] random_data(input logic [15:0] addr);
    logic [31:0] d;
    d = rnd();
    if (addr == 16'h0114 || addr == 16'h0118 || addr == 16'h0144) begin
      d[5:0] = rnd_range(9) == 0 ? 6'(rnd_range(63)) : 6'(rnd_range(NumT - 1));
      d[9:8] = rnd_range(9) == 0 ? 2'(rnd()) : 2'(rnd_range(1, 2));
    end
    if ((addr & 16'hfc3f) == 16'h0408 && rnd_range(1)) d = rnd_range(15);
    // clearing is kept rare so that status bits build up
    if ((addr == 16'h0018 || addr == 16'h001c) && rnd_range(3) != 0) d = '0;
    return d;
  endfunction

  task automatic random_traffic(input int count);
    for (int i = 0; i < count && rst_n; i++) begin
      logic [15:0] addr;
      logic [31:0] rdata;
      bit err;
      int waits;
      bit write;
      logic [3:0] strb;
      addr  = random_addr();
      write = rnd_range(1);
      strb  = rnd_range(9) == 0 ? 4'(rnd()) : 4'hf;
      apb_xfer(write, addr, random_data(addr), strb, rdata, err, waits);
      if (rnd_range(2) == 0) apb_idle(rnd_range(3));
    end
  endtask

  task automatic do_reset(input int cycles);
    rst_n   <= 1'b0;
    apb_req <= '0;
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  // watchdog
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $display("FAIL tb_mrb_regs: watchdog expired");
    $fatal(1);
  end

  initial begin
    logic [31:0] rdata;
    bit err;
    int waits;

    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'(seed) * 32'h9e37_79b9 + 32'h1234_5679;
    build_reg_list();
    for (int t = 0; t < MaxTables; t++) begin
      tb_version[t] = rnd();
      tb_retired[t] = rnd();
      tb_desc[t] = random_desc();
    end
    queue_consumer = '0;
    apb_req = '0;
    commit_ack_table = '0;
    commit_version = '0;
    job_done = '0;
    quiet_events();
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;

    // reset values and the whole address map, with a read in the first cycle after reset
    for (int a = 0; a < 'h1800; a += 4) apb_xfer(1'b0, 16'(a), '0, 4'hf, rdata, err, waits);
    for (int i = 0; i < 64; i++) begin
      apb_xfer(1'b0, 16'(rnd()), '0, 4'hf, rdata, err, waits);
    end
    apb_idle(2);

    // every register written with ones, then read back
    foreach (reg_list[i]) wr(reg_list[i], 32'hffff_ffff);
    for (int a = 0; a < 'h800; a += 4) apb_xfer(1'b0, 16'(a), '0, 4'hf, rdata, err, waits);
    foreach (reg_list[i]) wr(reg_list[i], random_data(reg_list[i]));
    foreach (reg_list[i]) apb_xfer(1'b0, reg_list[i], '0, 4'hf, rdata, err, waits);

    // strobes, read-only and unmapped writes
    foreach (reg_list[i]) apb_xfer(1'b1, reg_list[i], rnd(), 4'b0111, rdata, err, waits);
    wr(16'h0000, 32'h1234_5678);
    wr(16'h011c, 32'h1);
    wr(16'h0300, 32'h1);
    wr(16'h1000, 32'h1);
    expect_read(16'h0000, 32'h4d52_4231);
    expect_read(16'h0004, {8'd2, 8'(NumQ), 8'(NumT), 7'd0, Train});

    // ring size clamps to 4096 entries
    wr(16'h0408, 32'd13);
    expect_read(16'h0408, 32'd12);
    wr(16'h0408, 32'h8000_0003);
    expect_read(16'h0408, 32'd12);
    wr(16'h0408, 32'd7);
    expect_read(16'h0408, 32'd7);

    // staging copies, bad table numbers
    wr(16'h0100, 32'hdead_beef);
    wr(16'h0104, 32'h0000_1234);
    wr(16'h0108, 32'd4194304);
    wr(16'h010c, {13'd0, 3'd3, 6'd0, 10'd128});
    wr(16'h0110, 32'd192);
    wr(16'h0114, 32'd5);
    wr(16'h0114, 32'(NumT));
    wr(16'h0114, 32'(NumT - 1));

    // commit held off by the unit
    commit_ready <= 1'b0;
    fork
      apb_xfer(1'b1, 16'h0118, 32'd5, 4'hf, rdata, err, waits);
      begin
        repeat (7) @(negedge clk);
        commit_ready <= 1'b1;
      end
    join
    if (waits != 5) fail($sformatf("commit waited %0d cycles", waits));
    expect_read(16'h011c, 32'd0);
    @(negedge clk);
    commit_ack <= 1'b1;
    commit_ack_table <= 6'd5;
    commit_version <= 32'd6;
    @(negedge clk);
    commit_ack <= 1'b0;
    expect_read(16'h011c, 32'h0000_0501);
    expect_read(16'h0120, 32'd6);
    wr(16'h0118, 32'(NumT));
    expect_read(16'h011c, 32'h0000_0501);

    // lock and release, with the unit holding the command
    wr(16'h0140, 32'd91);
    lock_cmd_ready <= 1'b0;
    fork
      apb_xfer(1'b1, 16'h0144, 32'h0000_0105, 4'hf, rdata, err, waits);
      begin
        repeat (5) @(negedge clk);
        lock_cmd_ready <= 1'b1;
      end
    join
    if (waits != 3) fail($sformatf("lock waited %0d cycles", waits));
    expect_read(16'h0148, 32'h4);
    @(negedge clk);
    lock_ack <= 1'b1;
    @(negedge clk);
    lock_ack <= 1'b0;
    expect_read(16'h0148, 32'h1);
    wr(16'h0144, 32'h0000_0205);
    expect_read(16'h0148, 32'h4);
    @(negedge clk);
    release_ack <= 1'b1;
    @(negedge clk);
    release_ack <= 1'b0;
    expect_read(16'h0148, 32'h2);
    wr(16'h0144, 32'h0000_0005);
    wr(16'h0144, 32'h0000_0305);
    expect_read(16'h0148, 32'h2);

    // a lock refused at the software share, then one taken
    lock_cmd_full <= 1'b1;
    apb_xfer(1'b1, 16'h0144, 32'h0000_0105, 4'hf, rdata, err, waits);
    if (!err) fail("refused lock without PSLVERR");
    lock_cmd_full <= 1'b0;
    expect_read(16'h0148, 32'h8);
    lock_cmd_full <= 1'b1;
    wr(16'h0144, 32'h0000_0105);
    lock_cmd_full <= 1'b0;
    expect_read(16'h0148, 32'h8);
    apb_xfer(1'b1, 16'h0144, 32'h0000_0105, 4'hf, rdata, err, waits);
    if (err) fail("lock taken with PSLVERR");
    expect_read(16'h0148, 32'h4);
    @(negedge clk);
    lock_ack <= 1'b1;
    @(negedge clk);
    lock_ack <= 1'b0;
    expect_read(16'h0148, 32'h1);

    // interrupts, a job in error and the first error kept
    wr(16'h0014, 32'h7);
    wr(16'h0018, 32'hf);
    @(negedge clk);
    job_done_valid <= 1'b1;
    job_done.queue_id <= 4'd3;
    job_done.error <= ErrRowRead;
    job_done.first_bad_bag <= 32'd17;
    job_done.tag <= 32'hcafe;
    @(negedge clk);
    job_done.error <= ErrIndexRange;
    job_done.first_bad_bag <= 32'd2;
    @(negedge clk);
    job_done_valid <= 1'b0;
    repeat (2) @(negedge clk);
    if (!irq_done || !irq_error) fail("interrupts not raised");
    expect_read(16'h0400 + 3 * 'h40 + 'h1c, 32'(ErrRowRead));
    expect_read(16'h0400 + 3 * 'h40 + 'h20, 32'd17);
    expect_read(16'h0400 + 3 * 'h40 + 'h18, 32'd2);
    wr(16'h0400 + 3 * 'h40 + 'h1c, 32'd0);
    expect_read(16'h0400 + 3 * 'h40 + 'h20, 32'hffff_ffff);
    wr(16'h001c, 32'hffff);
    repeat (2) @(negedge clk);
    if (irq_done || irq_error) fail("interrupts not cleared");

    // a clear and a set in the same cycle
    fork
      wr(16'h001c, 32'hffff);
      begin
        repeat (2) @(negedge clk);
        job_done_valid <= 1'b1;
        job_done.queue_id <= 4'd1;
        job_done.error <= ErrNone;
        @(negedge clk);
        job_done_valid <= 1'b0;
      end
    join
    expect_read(16'h001c, 32'h2);
    fork
      wr(16'h0400 + 1 * 'h40 + 'h1c, 32'd0);
      begin
        repeat (2) @(negedge clk);
        job_done_valid <= 1'b1;
        job_done.queue_id <= 4'd1;
        job_done.error <= ErrBadDesc;
        @(negedge clk);
        job_done_valid <= 1'b0;
      end
    join
    expect_read(16'h0400 + 1 * 'h40 + 'h1c, 32'(ErrBadDesc));
    fork
      wr(16'h0018, 32'hf);
      begin
        repeat (2) @(negedge clk);
        retire_event <= 1'b1;
        @(negedge clk);
        retire_event <= 1'b0;
      end
    join
    expect_read(16'h0018, 32'h1);

    // Queue idle: disabled, not busy in the scheduler and every taken job completed. The bit is
    // registered, so each change is given two cycles before the read.
    wr(16'h0400 + 2 * 'h40 + 'h14, 32'h0000_0101);
    @(negedge clk);
    queue_consumer[2] <= ring_idx_t'(m_cpl_count[2][15:0] + 2);
    repeat (2) @(negedge clk);
    expect_read(16'h0400 + 2 * 'h40 + 'h38, 32'd0);
    wr(16'h0400 + 2 * 'h40 + 'h14, 32'h0000_0100);
    repeat (2) @(negedge clk);
    expect_read(16'h0400 + 2 * 'h40 + 'h38, 32'd0);
    @(negedge clk);
    job_done_valid <= 1'b1;
    job_done.queue_id <= 4'd2;
    job_done.error <= ErrNone;
    @(negedge clk);
    job_done_valid <= 1'b0;
    repeat (2) @(negedge clk);
    expect_read(16'h0400 + 2 * 'h40 + 'h38, 32'd0);
    @(negedge clk);
    job_done_valid <= 1'b1;
    @(negedge clk);
    job_done_valid <= 1'b0;
    repeat (2) @(negedge clk);
    expect_read(16'h0400 + 2 * 'h40 + 'h38, 32'd1);
    queue_busy[2] <= 1'b1;
    repeat (2) @(negedge clk);
    expect_read(16'h0400 + 2 * 'h40 + 'h38, 32'd0);
    queue_busy[2] <= 1'b0;
    repeat (2) @(negedge clk);
    expect_read(16'h0400 + 2 * 'h40 + 'h38, 32'd1);
    wr(16'h0400 + 2 * 'h40 + 'h38, 32'd0);
    expect_read(16'h0400 + 2 * 'h40 + 'h38, 32'd1);
    wr(16'h0400 + 2 * 'h40 + 'h14, 32'h0000_0103);
    repeat (2) @(negedge clk);
    expect_read(16'h0400 + 2 * 'h40 + 'h38, 32'd0);
    wr(16'h0400 + 2 * 'h40 + 'h14, 32'h0000_0100);
    repeat (2) @(negedge clk);
    expect_read(16'h0400 + 2 * 'h40 + 'h38, 32'd1);
    if (n_idle_reads == 0) fail("no idle queue read");

    // random traffic with random events and ready backpressure
    random_events = 1'b1;
    random_traffic(20000);

    // reset in mid-traffic, then an access in the first cycle after it
    for (int r = 0; r < 4; r++) begin
      fork
        random_traffic(100000);
        begin
          int delay;
          delay = rnd_range(50, 400);
          repeat (delay) @(negedge clk);
          #2;
          rst_n <= 1'b0;
        end
      join_any
      disable fork;
      #1;
      apb_req <= '0;
      repeat (rnd_range(1, 4)) @(negedge clk);
      fork
        begin
          rst_n <= 1'b1;
          apb_req.psel <= 1'b1;
          apb_req.penable <= 1'b0;
          apb_req.pwrite <= 1'b0;
          apb_req.paddr <= 16'h0000;
          apb_req.pstrb <= 4'hf;
          @(negedge clk);
          apb_req.penable <= 1'b1;
          @(posedge clk);
          if (!apb_rsp.pready || apb_rsp.prdata != IdValue) fail("first access after reset");
          #1;
          apb_req.penable <= 1'b0;
        end
      join
      random_traffic(500);
    end
    apb_idle(4);

    // a transfer whose setup falls in reset completes once reset ends
    random_events = 1'b0;
    quiet_events();
    @(negedge clk);
    rst_n <= 1'b0;
    apb_req.psel <= 1'b1;
    apb_req.penable <= 1'b0;
    apb_req.pwrite <= 1'b0;
    apb_req.paddr <= 16'h0004;
    apb_req.pstrb <= 4'hf;
    @(negedge clk);
    apb_req.penable <= 1'b1;
    @(negedge clk);
    rst_n <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (apb_rsp.pready) break;
      waits++;
    end
    if (waits != 1 || apb_rsp.prdata != {8'd2, 8'(NumQ), 8'(NumT), 7'd0, Train}) begin
      fail($sformatf("setup in reset: %0d waits, data %h", waits, apb_rsp.prdata));
    end
    apb_idle(2);
    expect_read(16'h0000, IdValue);

    $display(
        "reads %0d writes %0d slverr %0d table reads %0d commit waits %0d lock waits %0d races %0d",
        n_reads, n_writes, n_slverr, n_table_reads, n_commit_waits, n_lock_waits, n_races);
    $display("intake hold seen on %0d queue cycles, idle queue reads %0d, refused locks %0d", n_holds,
             n_idle_reads, n_refused);
    $display("intake hold after a step of one %0d, after a jump from a free ring %0d",
             n_step_holds, n_jump_holds);
    if (n_commit_waits == 0 || n_lock_waits == 0 || n_table_reads == 0 || n_slverr == 0 ||
        n_refused < 5 ||
        n_holds == 0 || n_step_holds == 0 || n_jump_holds == 0 || n_idle_reads < 20) begin
      fail("a case was not reached");
    end
    if (errors != 0) begin
      $display("FAIL tb_mrb_regs: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_mrb_regs");
    $finish;
  end

endmodule

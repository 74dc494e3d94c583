package mrb_pkg;

  // fixed widths
  localparam int unsigned AddrWidth = 48;
  localparam int unsigned DataWidth = 512;
  localparam int unsigned DataBytes = DataWidth / 8;
  localparam int unsigned AxiIdWidth = 8;
  localparam int unsigned ApbAddrWidth = 16;
  localparam int unsigned NumPorts = 2;
  localparam int unsigned LanesPerPipe = 64;
  localparam int unsigned Fp32PerBeat = DataWidth / 32;
  localparam int unsigned MaxDim = 512;
  localparam int unsigned MinDim = 8;
  localparam int unsigned MaxBags = 1 << 20;
  localparam int unsigned MaxBagRows = 65535;
  localparam int unsigned MaxRowBeats = 32;
  localparam int unsigned LineBytes = 128;
  localparam int unsigned MaxRowLines = 16;
  localparam int unsigned JobDescBytes = 128;
  localparam int unsigned RecordBytes = 64;
  localparam int unsigned MaxRingLog2 = 12;

  localparam int unsigned MaxTables = 64;
  localparam int unsigned MaxQueues = 16;
  localparam int unsigned MaxSlotsPerPipe = 64;
  localparam int unsigned MaxCountEntries = 324;
  localparam int unsigned MaxReadIds = 256;
  localparam int unsigned MaxWriteIds = 64;
  localparam int unsigned MaxOptimRows = 128;
  localparam int unsigned CountReleaseLanes = NumPorts + 1;

  localparam int unsigned SlotWidth = $clog2(MaxSlotsPerPipe);
  localparam int unsigned TableWidth = $clog2(MaxTables);
  localparam int unsigned QueueWidth = $clog2(MaxQueues);
  localparam int unsigned CountIdxWidth = $clog2(MaxCountEntries);
  localparam int unsigned BagIdxWidth = 20;
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned EntryCountWidth = 36;
  localparam int unsigned JobIdWidth = 8;
  localparam int unsigned RingIdxWidth = 16;
  localparam int unsigned StreamUserWidth = 24;
  localparam int unsigned FillIdxWidth = 6;
  localparam int unsigned FpAddStages = 5;
  localparam int unsigned FpMulStages = 3;

  // configuration
  typedef struct packed {
    int unsigned num_tables;
    int unsigned num_queues;
    int unsigned read_ids;
    int unsigned max_burst_beats;
    int unsigned slots_per_pipe;
    int unsigned queue_slot_cap;
    int unsigned window_rows;
    int unsigned window_beats;
    int unsigned dedup_entries;
    int unsigned cache_sets;
    int unsigned cache_ways;
    int unsigned cache_banks;
    int unsigned mshrs;
    int unsigned miss_filter;
    int unsigned row_locks;
    int unsigned hold_entries;
    int unsigned count_entries;
    // 64-byte chunks per pipe, half for index words and half for weights
    int unsigned index_chunks;
    int unsigned input_fifo_beats;
    int unsigned write_ids;
    int unsigned optim_rows;
    int unsigned optim_beats;
  } mrb_cfg_t;

  localparam mrb_cfg_t MrbDefaultCfg = '{
      num_tables: 64,
      num_queues: 16,
      read_ids: 256,
      max_burst_beats: 4,
      slots_per_pipe: 64,
      queue_slot_cap: 128,
      window_rows: 64,
      window_beats: 256,
      dedup_entries: 64,
      cache_sets: 256,
      cache_ways: 8,
      cache_banks: 8,
      mshrs: 64,
      miss_filter: 16,
      row_locks: 128,
      hold_entries: 1540,
      count_entries: 192,
      index_chunks: 256,
      input_fifo_beats: 16,
      write_ids: 64,
      optim_rows: 128,
      optim_beats: 1024
  };

  // the training variant keeps a count entry per optimizer row in progress and per
  // skipped gradient bag waiting in the optimizer's four-entry completion queue
  localparam mrb_cfg_t MrbTrainCfg = '{
      num_tables: 64,
      num_queues: 16,
      read_ids: 256,
      max_burst_beats: 4,
      slots_per_pipe: 64,
      queue_slot_cap: 128,
      window_rows: 64,
      window_beats: 256,
      dedup_entries: 64,
      cache_sets: 256,
      cache_ways: 8,
      cache_banks: 8,
      mshrs: 64,
      miss_filter: 16,
      row_locks: 128,
      hold_entries: 1540,
      count_entries: 324,
      index_chunks: 256,
      input_fifo_beats: 16,
      write_ids: 64,
      optim_rows: 128,
      optim_beats: 1024
  };

  // reduced sizes for unit layouts, at the smallest row lock, hold and count pools that the
  // sizing rules allow with two slots per pipe (count pool sized for mrb_train)
  localparam mrb_cfg_t MrbLayoutCfg = '{
      num_tables: 4,
      num_queues: 4,
      read_ids: 32,
      max_burst_beats: 4,
      slots_per_pipe: 2,
      queue_slot_cap: 4,
      window_rows: 16,
      window_beats: 64,
      dedup_entries: 8,
      cache_sets: 16,
      cache_ways: 4,
      cache_banks: 2,
      mshrs: 8,
      miss_filter: 4,
      row_locks: 34,
      hold_entries: 52,
      count_entries: 16,
      index_chunks: 8,
      input_fifo_beats: 16,
      write_ids: 8,
      optim_rows: 2,
      optim_beats: 64
  };

  // scalar types
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [DataBytes-1:0] strb_t;
  typedef logic [AxiIdWidth-1:0] axi_id_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [TableWidth-1:0] table_t;
  typedef logic [QueueWidth-1:0] queue_t;
  typedef logic [CountIdxWidth-1:0] count_idx_t;
  typedef logic [BagIdxWidth-1:0] bag_idx_t;
  typedef logic [BagIdxWidth:0] bag_count_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [EntryCountWidth-1:0] entry_count_t;
  typedef logic [JobIdWidth-1:0] job_id_t;
  typedef logic [RingIdxWidth-1:0] ring_idx_t;
  typedef logic [31:0] version_t;
  typedef logic [31:0] row_t;
  typedef logic [31:0] fp32_t;
  typedef logic [15:0] fp16_t;
  typedef logic [9:0] dim_t;
  // log2 of the accumulator copies a bag's rows spread over
  typedef logic [1:0] copy_log2_t;
  typedef logic [15:0] stride_t;
  typedef logic [4:0] beat_idx_t;
  typedef logic [5:0] beat_count_t;
  typedef logic [3:0] line_idx_t;
  typedef logic [8:0] elem_idx_t;
  typedef logic [FillIdxWidth-1:0] fill_idx_t;

  // encodings
  typedef enum logic [2:0] {
    FmtFp32 = 3'd0,
    FmtBf16 = 3'd1,
    FmtFp16 = 3'd2,
    FmtInt8 = 3'd3,
    FmtInt4 = 3'd4
  } row_fmt_e;

  typedef enum logic [1:0] {
    PoolSum  = 2'd0,
    PoolMean = 2'd1,
    PoolMax  = 2'd2,
    PoolWsum = 2'd3
  } pool_mode_e;

  typedef enum logic {
    OrderArrival       = 1'b0,
    OrderDeterministic = 1'b1
  } order_e;

  typedef enum logic [1:0] {
    OorZero  = 2'd0,
    OorSkip  = 2'd1,
    OorAbort = 2'd2
  } oor_policy_e;

  typedef enum logic [1:0] {
    OutFp32 = 2'd0,
    OutBf16 = 2'd1,
    OutFp16 = 2'd2
  } out_fmt_e;

  typedef enum logic [3:0] {
    OpLookup = 4'd1,
    OpGrad   = 4'd2
  } job_op_e;

  typedef enum logic {
    OptSgd     = 1'b0,
    OptAdagrad = 1'b1
  } optimizer_e;

  typedef enum logic [7:0] {
    ErrNone        = 8'h00,
    ErrDescRead    = 8'h01,
    ErrOffsetRead  = 8'h02,
    ErrIndexRead   = 8'h03,
    ErrWeightRead  = 8'h04,
    ErrRowRead     = 8'h05,
    ErrIndexRange  = 8'h06,
    ErrBadDesc     = 8'h07,
    ErrShapeChange = 8'h08,
    ErrBadOffsets  = 8'h09,
    ErrOptimMem    = 8'h0a,
    ErrOutWrite    = 8'h0b
  } err_code_e;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // table descriptor
  typedef struct packed {
    addr_t    base;
    row_t     rows;
    dim_t     dim;
    row_fmt_e fmt;
    stride_t  stride;
  } tbl_desc_t;

  // job descriptor, as read from the ring
  localparam int unsigned JobCtrlOpLsb = 0;
  localparam int unsigned JobCtrlPoolLsb = 4;
  localparam int unsigned JobCtrlOrderBit = 6;
  localparam int unsigned JobCtrlOorLsb = 8;
  localparam int unsigned JobCtrlIdx64Bit = 10;
  localparam int unsigned JobCtrlOff64Bit = 11;
  localparam int unsigned JobCtrlOutFmtLsb = 12;
  localparam int unsigned JobCtrlOptBit = 14;
  localparam int unsigned JobCtrlTableLsb = 16;

  typedef struct packed {
    job_op_e     op;
    pool_mode_e  pool;
    order_e      order;
    oor_policy_e oor;
    logic        idx64;
    logic        off64;
    out_fmt_e    out_fmt;
    optimizer_e  optimizer;
    table_t      table_id;
    bag_count_t  num_bags;
    logic [31:0] tag;
    addr_t       offsets_addr;
    addr_t       indices_addr;
    addr_t       weights_addr;
    addr_t       output_addr;
    fp32_t       learning_rate;
    fp32_t       epsilon;
    logic [31:0] seed;
    addr_t       grads_addr;
    addr_t       rows_addr;
    addr_t       state_addr;
  } job_desc_t;

  // reserved descriptor bytes are read and ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic job_desc_t job_desc_decode(input logic [2*DataWidth-1:0] raw);
    job_desc_t desc;
    logic [31:0] ctrl;
    ctrl = raw[31:0];
    desc.op = job_op_e'(ctrl[JobCtrlOpLsb+:4]);
    desc.pool = pool_mode_e'(ctrl[JobCtrlPoolLsb+:2]);
    desc.order = order_e'(ctrl[JobCtrlOrderBit]);
    desc.oor = oor_policy_e'(ctrl[JobCtrlOorLsb+:2]);
    desc.idx64 = ctrl[JobCtrlIdx64Bit];
    desc.off64 = ctrl[JobCtrlOff64Bit];
    desc.out_fmt = out_fmt_e'(ctrl[JobCtrlOutFmtLsb+:2]);
    desc.optimizer = optimizer_e'(ctrl[JobCtrlOptBit]);
    desc.table_id = ctrl[JobCtrlTableLsb+:TableWidth];
    desc.num_bags = raw[32+:BagIdxWidth+1];
    desc.tag = raw[64+:32];
    desc.offsets_addr = raw[128+:AddrWidth];
    desc.indices_addr = raw[192+:AddrWidth];
    desc.weights_addr = raw[256+:AddrWidth];
    desc.output_addr = raw[320+:AddrWidth];
    desc.learning_rate = raw[384+:32];
    desc.epsilon = raw[416+:32];
    desc.seed = raw[448+:32];
    desc.grads_addr = raw[512+:AddrWidth];
    desc.rows_addr = raw[576+:AddrWidth];
    desc.state_addr = raw[640+:AddrWidth];
    return desc;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // completion record, one 64-byte beat
  typedef struct packed {
    logic [31:0] tag;
    err_code_e   error;
    queue_t      queue_id;
    job_op_e     op;
    logic [31:0] ring_index;
    logic [31:0] first_bad_bag;
    logic [31:0] bags_done;
    version_t    version;
  } cpl_record_t;

  localparam logic [31:0] NoBadBag = 32'hffff_ffff;

  function automatic data_t cpl_record_encode(input cpl_record_t record);
    data_t beat;
    beat = '0;
    beat[31:0] = record.tag;
    beat[39:32] = record.error;
    beat[47:44] = record.queue_id;
    beat[51:48] = record.op;
    beat[95:64] = record.ring_index;
    beat[127:96] = record.first_bad_bag;
    beat[159:128] = record.bags_done;
    beat[191:160] = record.version;
    return beat;
  endfunction

  // stream user field
  typedef enum logic {
    KindVector = 1'b0,
    KindRecord = 1'b1
  } stream_kind_e;

  typedef struct packed {
    logic [1:0]   reserved;
    bag_idx_t     bag;
    logic         error;
    stream_kind_e kind;
  } stream_user_t;

  // row geometry
  function automatic logic [11:0] row_data_bytes(input row_fmt_e fmt, input dim_t dim);
    case (fmt)
      FmtFp32: return {dim, 2'b00};
      FmtBf16, FmtFp16: return {1'b0, dim, 1'b0};
      FmtInt8: return {2'b00, dim};
      default: return {3'b000, dim[9:1]};
    endcase
  endfunction

  function automatic logic fmt_is_quant(input row_fmt_e fmt);
    return fmt == FmtInt8 || fmt == FmtInt4;
  endfunction

  function automatic beat_count_t row_data_beats(input row_fmt_e fmt, input dim_t dim);
    return beat_count_t'((row_data_bytes(fmt, dim) + 12'(DataBytes - 1)) >> 6);
  endfunction

  // fmt of a gradient bag is that of its FP32 gradient entries, so the fetch
  // unit passes the format of the table's rows in out_fmt instead
  function automatic row_fmt_e row_fmt_of_grad(input out_fmt_e out_fmt);
    case (out_fmt)
      OutBf16: return FmtBf16;
      OutFp16: return FmtFp16;
      default: return FmtFp32;
    endcase
  endfunction

  function automatic logic [11:0] row_bytes(input row_fmt_e fmt, input dim_t dim);
    return row_data_bytes(fmt, dim) + (fmt_is_quant(fmt) ? 12'd4 : 12'd0);
  endfunction

  function automatic logic [4:0] row_lines(input row_fmt_e fmt, input dim_t dim);
    return 5'((row_bytes(fmt, dim) + 12'(LineBytes - 1)) >> 7);
  endfunction

  function automatic logic [6:0] elems_per_beat(input row_fmt_e fmt);
    case (fmt)
      FmtFp32: return 7'd16;
      FmtBf16, FmtFp16: return 7'd32;
      default: return 7'd64;
    endcase
  endfunction

  // APB
  typedef struct packed {
    logic [ApbAddrWidth-1:0] paddr;
    logic [2:0]              pprot;
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [31:0]             pwdata;
    logic [3:0]              pstrb;
  } apb_req_t;

  typedef struct packed {
    logic [31:0] prdata;
    logic        pready;
    logic        pslverr;
  } apb_rsp_t;

  // AXI4 channels
  typedef struct packed {
    axi_id_t    id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t    id;
    data_t      data;
    logic [1:0] resp;
    logic       last;
  } axi_r_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_rd_req_t;

  typedef struct packed {
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rd_rsp_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  // AXI4-Stream
  typedef struct packed {
    data_t        tdata;
    strb_t        tkeep;
    logic         tlast;
    queue_t       tid;
    stream_user_t tuser;
    logic         tvalid;
  } stream_req_t;

  typedef struct packed {logic tready;} stream_rsp_t;

  // register map
  localparam logic [ApbAddrWidth-1:0] RegId = 16'h0000;
  localparam logic [ApbAddrWidth-1:0] RegHwConfig = 16'h0004;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 16'h0010;
  localparam logic [ApbAddrWidth-1:0] RegIrqMask = 16'h0014;
  localparam logic [ApbAddrWidth-1:0] RegEventStatus = 16'h0018;
  localparam logic [ApbAddrWidth-1:0] RegDoneStatus = 16'h001c;
  localparam logic [ApbAddrWidth-1:0] RegErrSummary = 16'h0020;

  localparam logic [ApbAddrWidth-1:0] RegStageBaseLo = 16'h0100;
  localparam logic [ApbAddrWidth-1:0] RegStageBaseHi = 16'h0104;
  localparam logic [ApbAddrWidth-1:0] RegStageRows = 16'h0108;
  localparam logic [ApbAddrWidth-1:0] RegStageShape = 16'h010c;
  localparam logic [ApbAddrWidth-1:0] RegStageStride = 16'h0110;
  localparam logic [ApbAddrWidth-1:0] RegStageWrite = 16'h0114;
  localparam logic [ApbAddrWidth-1:0] RegCommit = 16'h0118;
  localparam logic [ApbAddrWidth-1:0] RegCommitStatus = 16'h011c;
  localparam logic [ApbAddrWidth-1:0] RegCommitVersion = 16'h0120;

  localparam logic [ApbAddrWidth-1:0] RegLockRow = 16'h0140;
  localparam logic [ApbAddrWidth-1:0] RegLockCmd = 16'h0144;
  localparam logic [ApbAddrWidth-1:0] RegLockStatus = 16'h0148;

  localparam logic [ApbAddrWidth-1:0] RegCountBase = 16'h0200;
  localparam int unsigned NumCounters = 12;

  localparam logic [ApbAddrWidth-1:0] RegQueueBase = 16'h0400;
  localparam int unsigned QueueStride = 'h40;
  localparam logic [7:0] QRingBaseLo = 8'h00;
  localparam logic [7:0] QRingBaseHi = 8'h04;
  localparam logic [7:0] QRingSize = 8'h08;
  localparam logic [7:0] QDoorbell = 8'h0c;
  localparam logic [7:0] QConsumer = 8'h10;
  localparam logic [7:0] QConfig = 8'h14;
  localparam logic [7:0] QCplCount = 8'h18;
  localparam logic [7:0] QErrStatus = 8'h1c;
  localparam logic [7:0] QErrBag = 8'h20;
  localparam logic [7:0] QErrTag = 8'h24;
  localparam logic [7:0] QCplBaseLo = 8'h28;
  localparam logic [7:0] QCplBaseHi = 8'h2c;
  localparam logic [7:0] QCplProducer = 8'h30;
  localparam logic [7:0] QCplConsumer = 8'h34;
  localparam logic [7:0] QStatus = 8'h38;

  localparam logic [ApbAddrWidth-1:0] RegTableBase = 16'h1000;
  localparam int unsigned TableStride = 'h20;
  localparam logic [7:0] TVersion = 8'h00;
  localparam logic [7:0] TRetired = 8'h04;
  localparam logic [7:0] TBaseLo = 8'h08;
  localparam logic [7:0] TBaseHi = 8'h0c;
  localparam logic [7:0] TRows = 8'h10;
  localparam logic [7:0] TShape = 8'h14;
  localparam logic [7:0] TStride = 8'h18;

  localparam logic [31:0] IdValue = 32'h4d52_4231;

  typedef enum logic [1:0] {
    LockOpLock    = 2'd1,
    LockOpRelease = 2'd2
  } lock_op_e;

  // queue configuration, as held in registers
  typedef struct packed {
    logic       enable;
    logic       pause;
    logic [1:0] priority_level;
    logic [7:0] weight;
    logic [7:0] slot_cap;
    logic [3:0] ring_log2;
    addr_t      ring_base;
    addr_t      cpl_base;
  } queue_cfg_t;

  // unit interfaces

  // fetch to qsched: a queue with a bag ready to dispatch
  typedef struct packed {logic [SeqWidth:0] rows;} bag_offer_t;

  // qsched to fetch: dispatch grant
  typedef struct packed {
    queue_t queue_id;
    logic   pipe;
    slot_t  slot;
  } dispatch_grant_t;

  // fetch to tblver: snapshot at dispatch
  typedef struct packed {
    tbl_desc_t  desc;
    version_t   version;
    count_idx_t count_idx;
  } tbl_snapshot_t;

  // fetch to pool and out: a dispatched bag
  typedef struct packed {
    queue_t            queue_id;
    logic              pipe;
    slot_t             slot;
    job_id_t           job;
    bag_idx_t          bag;
    entry_count_t      rows;
    pool_mode_e        pool;
    order_e            order;
    row_fmt_e          fmt;
    dim_t              dim;
    out_fmt_e          out_fmt;
    logic              grad;
    logic              poisoned;
    count_idx_t        count_idx;
    version_t          version;
    table_t            table_id;
    addr_t             target_addr;
    row_t              grad_row;
    logic              grad_skip;
    addr_t             state_addr;
    optimizer_e        optimizer;
    fp32_t             learning_rate;
    fp32_t             epsilon;
    logic [31:0]       seed;
  } bag_ctx_t;

  // fetch to out: the end of a job's dispatch
  typedef struct packed {
    queue_t      queue_id;
    job_id_t     job;
    job_op_e     op;
    logic [31:0] tag;
    ring_idx_t   ring_index;
    bag_count_t  bags;
    err_code_e   error;
    logic [31:0] first_bad_bag;
    version_t    version;
    addr_t       output_addr;
  } job_end_t;

  // row request, fetch to rowlock to dedup to cache
  typedef struct packed {
    slot_t       slot;
    seq_t        seq;
    table_t      table_id;
    version_t    version;
    row_t        row;
    addr_t       addr;
    row_fmt_e    fmt;
    dim_t        dim;
    beat_count_t beats;
    fp32_t       weight;
    logic        reserved;
    logic        epoch;
    logic        direct;
  } row_req_t;

  // rows retired without data (zero, skip, poison)
  typedef enum logic [1:0] {
    RetireZero   = 2'd0,
    RetireSkip   = 2'd1,
    RetirePoison = 2'd2
  } retire_kind_e;

  typedef struct packed {
    slot_t        slot;
    seq_t         seq;
    entry_count_t count;
    retire_kind_e kind;
  } row_retire_t;

  // cache to axim: a row read
  typedef struct packed {
    addr_t       addr;
    row_fmt_e    fmt;
    dim_t        dim;
    beat_count_t beats;
    logic        deliver;
    slot_t       slot;
    seq_t        seq;
    fp32_t       weight;
    logic        epoch;
    logic        reserved;
    logic        fill;
    fill_idx_t   fill_idx;
  } mem_req_t;

  // axim to cache: fill data
  typedef struct packed {
    fill_idx_t fill_idx;
    beat_idx_t beat;
    logic      last;
    logic      error;
    data_t     data;
  } fill_beat_t;

  // axim and cache to pool: one row beat for a bag
  typedef struct packed {
    slot_t     slot;
    seq_t      seq;
    beat_idx_t beat;
    logic      last;
    logic      error;
    fp32_t     weight;
    fp16_t     scale;
    fp16_t     bias;
    logic      epoch;
    logic      reserved;
    logic      cached;
    data_t     data;
  } pipe_beat_t;

  // pool to dequant and back
  typedef struct packed {
    slot_t     slot;
    seq_t      seq;
    logic      last;
    logic      error;
    row_fmt_e  fmt;
    elem_idx_t first_elem;
    fp32_t     weight;
    fp16_t     scale;
    fp16_t     bias;
    data_t     data;
  } deq_in_t;

  typedef struct packed {
    slot_t                         slot;
    seq_t                          seq;
    logic                          last;
    logic                          error;
    elem_idx_t                     first_elem;
    logic [6:0]                    lanes;
    fp32_t                         weight;
    logic [LanesPerPipe-1:0][31:0] value;
  } deq_out_t;

  // fetch to axim: descriptor, offset, index and weight reads
  typedef struct packed {
    addr_t      addr;
    logic [2:0] beats;
    logic [9:0] tag;
  } aux_req_t;

  typedef struct packed {
    logic [9:0] tag;
    logic [1:0] beat;
    logic       last;
    logic       error;
    data_t      data;
  } aux_beat_t;

  // out to regs: a job completed
  typedef struct packed {
    queue_t      queue_id;
    err_code_e   error;
    logic [31:0] first_bad_bag;
    logic [31:0] tag;
  } job_done_t;

  // regs to rowlock: row patch command
  typedef struct packed {
    lock_op_e op;
    table_t   table_id;
    row_t     row;
  } lock_cmd_t;

  // rowlock to cache: drop the lines of one row
  typedef struct packed {
    table_t table_id;
    row_t   row;
  } row_inval_t;

  // cache to dedup: a new allocating fill, and its end
  typedef struct packed {
    fill_idx_t fill_idx;
    table_t    table_id;
    version_t  version;
    row_t      row;
  } dedup_alloc_t;

  typedef struct packed {
    fill_idx_t fill_idx;
    logic      installed;
  } fill_done_t;

  // pool to fetch: next row to be summed in a bag
  typedef struct packed {
    slot_t slot;
    seq_t  seq;
  } head_update_t;

  // pool to out: a bag whose rows are all summed
  typedef struct packed {
    slot_t             slot;
    logic [SeqWidth:0] rows;
    logic              error;
  } bag_done_t;

  // pool to out: accumulator drain, sixteen binary32 lanes a beat
  typedef struct packed {
    data_t data;
    logic  last;
  } acc_beat_t;

  // out to qsched: a slot whose vector has left
  typedef struct packed {
    logic   pipe;
    slot_t  slot;
    queue_t queue_id;
  } slot_free_t;

  // performance counters
  typedef enum logic [3:0] {
    CntBags        = 4'd0,
    CntRows        = 4'd1,
    CntJobs        = 4'd2,
    CntPort0Beats  = 4'd3,
    CntPort1Beats  = 4'd4,
    CntCacheHits   = 4'd5,
    CntCacheMisses = 4'd6,
    CntDedupMerges = 4'd7,
    CntLockHolds   = 4'd8,
    CntCommits     = 4'd9,
    CntStreamBeats = 4'd10,
    CntCycles      = 4'd11
  } counter_e;

  // training variant

  // write clients of each memory port
  localparam int unsigned NumWriteClients = 4;

  typedef enum logic [1:0] {
    WriteVector   = 2'd0,
    WriteRecord   = 2'd1,
    WriteOptRow   = 2'd2,
    WriteOptState = 2'd3
  } write_client_e;

  localparam int unsigned WriteTagWidth = 8;
  typedef logic [WriteTagWidth-1:0] write_tag_t;

  // client to axim: a run of whole beats from a 64-byte aligned address
  typedef struct packed {
    addr_t       addr;
    beat_count_t beats;
    write_tag_t  tag;
  } write_run_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } write_beat_t;

  // axim to client: every burst of a run has its B response
  typedef struct packed {
    write_tag_t tag;
    logic       error;
  } write_done_t;

  // optimizer reads, always accepted into space reserved before issue
  localparam int unsigned OptTagWidth = 8;
  typedef logic [OptTagWidth-1:0] opt_tag_t;

  typedef struct packed {
    addr_t       addr;
    beat_count_t beats;
    opt_tag_t    tag;
  } opt_read_t;

  typedef struct packed {
    opt_tag_t  tag;
    beat_idx_t beat;
    logic      last;
    logic      error;
    data_t     data;
  } opt_beat_t;

  // optimizer row locks, one ticket per row in progress
  typedef logic [$clog2(MaxOptimRows)-1:0] opt_ticket_t;

  typedef struct packed {
    lock_op_e    op;
    table_t      table_id;
    row_t        row;
    opt_ticket_t ticket;
  } opt_lock_cmd_t;

  typedef struct packed {
    lock_op_e    op;
    opt_ticket_t ticket;
  } opt_lock_ack_t;

  // optimizer ring space, taken and freed in blocks of four beats; the gradient ring holds half
  // of the configured beats and each port's row ring a quarter
  localparam int unsigned OptBlockBeats = 4;
  localparam int unsigned OptMaxRowBlocks = MaxRowBeats / OptBlockBeats;

  typedef logic [$clog2(OptMaxRowBlocks+1)-1:0] opt_blocks_t;

  function automatic int unsigned opt_grad_ring_blocks(input int unsigned optim_beats);
    return optim_beats / 2 / OptBlockBeats;
  endfunction

  function automatic int unsigned opt_row_ring_blocks(input int unsigned optim_beats);
    return optim_beats / 4 / OptBlockBeats;
  endfunction

  // optimizer space of one gradient row, in blocks of the gradient ring and of its port's row ring
  typedef struct packed {
    opt_blocks_t grad;
    opt_blocks_t row;
  } opt_need_t;

  function automatic opt_need_t opt_need_of(input row_fmt_e fmt, input dim_t dim);
    beat_count_t grad_beats;
    beat_count_t row_beats;
    opt_need_t   need;
    grad_beats = beat_count_t'((dim + dim_t'(15)) >> 4);
    row_beats  = row_data_beats(fmt, dim);
    need.grad  = opt_blocks_t'((grad_beats + beat_count_t'(OptBlockBeats - 1)) >> $clog2(OptBlockBeats));
    need.row   = opt_blocks_t'((row_beats + beat_count_t'(OptBlockBeats - 1)) >> $clog2(OptBlockBeats));
    return need;
  endfunction

  // optim to out: tickets and ring blocks given back in one cycle, a skipped header's need
  // and one block a ring
  typedef logic [$clog2(OptMaxRowBlocks+2)-1:0] credit_blocks_t;

  typedef struct packed {
    logic [1:0]                    tickets;
    credit_blocks_t                grad;
    credit_blocks_t [NumPorts-1:0] row;
  } opt_credit_t;

  // out to optim: header of a gradient accumulator, whose beats follow on acc_beat_t
  typedef struct packed {
    logic  pipe;
    slot_t slot;
    logic  error;
  } grad_vec_t;

  // optim to out: one gradient row finished (written and unlocked, or skipped)
  typedef struct packed {
    queue_t   queue_id;
    job_id_t  job;
    bag_idx_t bag;
    logic     error;
  } grad_done_t;

endpackage

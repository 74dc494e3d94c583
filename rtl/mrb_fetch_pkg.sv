package mrb_fetch_pkg;

  import mrb_pkg::*;

  // index buffer geometry
  localparam int unsigned ChunkEntries = 4;
  localparam int unsigned EntryWidth = $clog2(ChunkEntries);
  localparam int unsigned OffsetSlots = 2;
  localparam int unsigned BeatAddrWidth = AddrWidth - 6;
  localparam fp32_t WeightOne = 32'h3f80_0000;

  typedef logic [BeatAddrWidth-1:0] beat_addr_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef entry_count_t row_count_t;

  // aux read tags
  typedef enum logic [1:0] {
    TagDesc   = 2'd0,
    TagOffset = 2'd1,
    TagIndex  = 2'd2,
    TagWeight = 2'd3
  } tag_kind_e;

  typedef struct packed {
    tag_kind_e  kind;
    logic [7:0] payload;
  } aux_tag_t;

  // chunk number of the index or weight pool, seven bits in a read tag
  localparam int unsigned ChunkIdWidth = 7;

  typedef logic [ChunkIdWidth-1:0] chunk_id_t;

  // offset tags carry the stream in this payload bit, the segment rows of a gradient job or offsets
  localparam int unsigned RowsStreamBit = QueueWidth + 1;

  typedef enum logic [1:0] {
    EntryEmpty   = 2'd0,
    EntryPending = 2'd1,
    EntryFull    = 2'd2
  } entry_state_e;

  // dispatch to a pipe: everything a slot needs for its bag
  typedef struct packed {
    slot_t       slot;
    queue_t      queue_id;
    job_id_t     job;
    bag_idx_t    bag;
    row_count_t  rows;
    addr_t       index_addr;
    addr_t       weight_addr;
    logic        idx64;
    logic        wsum;
    order_e      order;
    oor_policy_e oor;
    logic        poisoned;
    version_t    version;
    table_t      table_id;
    tbl_desc_t   desc;
    logic        grad;
    logic        skip;
    addr_t       row_base;
    stride_t     row_stride;
    bag_ctx_t    header;
  } slot_init_t;

  // static slot context, kept in a ram per pipe
  typedef struct packed {
    addr_t       base;
    row_t        table_rows;
    stride_t     stride;
    row_fmt_e    fmt;
    dim_t        dim;
    beat_count_t beats;
    version_t    version;
    table_t      table_id;
    oor_policy_e oor;
    logic        idx64;
    logic        direct;
    queue_t      queue_id;
    job_id_t     job;
    bag_idx_t    bag;
  } slot_ctx_t;

  // a job stops at a bag
  typedef struct packed {
    queue_t    queue_id;
    job_id_t   job;
    bag_idx_t  bag;
    err_code_e error;
  } stop_event_t;

  // one pick of the row issue arbiter
  typedef struct packed {
    slot_t      slot;
    seq_t       seq;
    logic       last;
    logic       reserved;
    logic       poison_run;
    logic       skip_run;
    row_count_t run_count;
    chunk_id_t  index_chunk;
    logic [3:0] index_word;
    chunk_id_t  weight_chunk;
    logic [3:0] weight_word;
    logic       index_error;
    logic       weight_error;
    logic       wsum;
  } pick_t;

  function automatic logic [9:0] chunk_tag(input tag_kind_e kind, input slot_t slot,
                                           input entry_t entry);
    aux_tag_t tag;
    tag.kind = kind;
    tag.payload = 8'({slot, entry});
    return tag;
  endfunction

  function automatic logic [9:0] job_tag(input tag_kind_e kind, input logic buffer,
                                         input queue_t queue_id);
    aux_tag_t tag;
    tag.kind = kind;
    tag.payload = 8'({buffer, queue_id});
    return tag;
  endfunction

  function automatic logic [9:0] rows_tag(input logic buffer, input queue_t queue_id);
    aux_tag_t tag;
    tag.kind = TagOffset;
    tag.payload = 8'({1'b1, buffer, queue_id});
    return tag;
  endfunction

  // output vector or gradient vector size in 64-byte units
  function automatic logic [5:0] vector_units(input logic wide, input dim_t dim);
    return wide ? 6'((11'(dim) + 11'd15) >> 4) : 6'((11'(dim) + 11'd31) >> 5);
  endfunction

endpackage

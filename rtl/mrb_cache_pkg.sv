package mrb_cache_pkg;

  import mrb_pkg::*;

  // per-pipe buffering
  localparam int unsigned RowSlots = 8;
  localparam int unsigned RowSlotWidth = $clog2(RowSlots);
  localparam int unsigned MergeEntries = 4;
  localparam int unsigned MissDepth = 4;
  localparam int unsigned HitDepth = 4;

  localparam int unsigned BeatsPerLine = LineBytes / DataBytes;
  localparam int unsigned MaxSetWidth = 16;
  localparam int unsigned TagClients = NumPorts;
  localparam int unsigned DrainPorts = 2;
  localparam int unsigned DataGroups = 2;

  typedef logic [RowSlotWidth-1:0] row_slot_t;
  typedef logic [MaxRowLines-1:0] line_mask_t;
  typedef logic [$clog2(MaxRowLines+1)-1:0] line_count_t;

  typedef struct packed {
    table_t   table_id;
    version_t version;
    row_t     row;
  } row_key_t;

  typedef struct packed {
    table_t    table_id;
    version_t  version;
    row_t      row;
    line_idx_t line;
  } line_tag_t;

  // The line number is folded into the low set bits on its own, so the lines of
  // one row fall in distinct sets and distinct banks, and the line of a set is
  // recovered from the row's base set with one xor.
  function automatic logic [MaxSetWidth-1:0] base_set(input table_t table_id, input row_t row,
                                                      input int unsigned width);
    logic [MaxSetWidth-1:0] hash;
    hash = '0;
    for (int i = 0; i < 32; i++) begin
      hash[i%width] ^= row[i];
    end
    for (int i = 0; i < TableWidth; i++) begin
      hash[(i+MaxRowLines/4)%width] ^= table_id[i];
    end
    return hash;
  endfunction

  // scale position in 32-bit words from the row start
  function automatic logic [9:0] scale_word(input row_fmt_e fmt, input dim_t dim);
    return 10'(row_data_bytes(fmt, dim) >> 2);
  endfunction

endpackage

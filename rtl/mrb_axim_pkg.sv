package mrb_axim_pkg;

  import mrb_pkg::*;

  localparam int unsigned BeatShift = 6;
  localparam int unsigned PageBeats = 4096 / DataBytes;

  typedef logic [BeatShift-3:0] scale_word_t;

  // per-ID context, written when the ID is handed out
  typedef struct packed {
    logic        aux;
    logic        opt;
    logic        deliver;
    logic        fill;
    fill_idx_t   fill_idx;
    slot_t       slot;
    seq_t        seq;
    fp32_t       weight;
    logic        epoch;
    logic        reserved;
    logic [9:0]  tag;
    beat_count_t beats;
    logic        quant;
    beat_idx_t   scale_beat;
    scale_word_t scale_word;
  } axim_ctx_t;

  // one request waiting to be cut into bursts
  typedef struct packed {
    axi_id_t     id;
    addr_t       addr;
    beat_count_t beats;
    logic        quant;
    addr_t       scale_addr;
  } axim_burst_t;

  // per-ID progress through the R channel
  typedef struct packed {
    beat_count_t count;
    logic        scale_done;
    logic        error;
  } axim_progress_t;

endpackage

module mrb_cache_reader
  import mrb_pkg::*;
  import mrb_cache_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    localparam int unsigned SetWidth = $clog2(Cfg.cache_sets),
    localparam int unsigned WayWidth = $clog2(Cfg.cache_ways)
) (
    input logic clk,
    input logic rst_n,
    input logic row_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the address and table identity of a hit row are not needed here
    input row_req_t row,
    // verilator lint_on UNUSEDSIGNAL
    input logic [SetWidth-1:0] row_base,
    input logic [MaxRowLines-1:0][WayWidth-1:0] row_ways,
    output logic row_done,
    output logic read_valid,
    output logic [SetWidth-1:0] read_set,
    output logic [WayWidth-1:0] read_way,
    output logic read_half,
    input logic read_grant,
    input data_t read_data,
    output logic hit_valid,
    output pipe_beat_t hit,
    input logic hit_ready
);

  typedef struct packed {
    logic       scale;
    logic       quant;
    logic [3:0] scale_word;
    slot_t      slot;
    seq_t       seq;
    beat_idx_t  beat;
    logic       last;
    fp32_t      weight;
    logic       epoch;
    logic       reserved;
  } read_meta_t;

  localparam int unsigned CountWidth = $clog2(HitDepth + 1);

  logic quant;
  logic [9:0] scale_position;
  logic scale_pending_q;
  logic scale_read;
  beat_idx_t beat_q;
  logic [5:0] target_beat;
  line_idx_t target_line;
  logic last_beat;
  logic s1_valid_q;
  read_meta_t s1_meta_q;
  fp16_t scale_q;
  fp16_t bias_q;
  logic [CountWidth-1:0] fifo_count;
  logic space;
  pipe_beat_t push_beat;
  logic push_valid;

  // quantized rows read the beat holding scale and bias first
  assign quant = fmt_is_quant(row.fmt);
  assign scale_position = scale_word(row.fmt, row.dim);
  assign scale_read = scale_pending_q && quant;
  assign target_beat = scale_read ? scale_position[9:4] : {1'b0, beat_q};
  assign target_line = line_idx_t'(target_beat >> 1);
  assign last_beat = !scale_read && {1'b0, beat_q} == 6'(row.beats) - 6'd1;

  assign space = 32'(fifo_count) + 32'(s1_valid_q) < HitDepth;
  assign read_valid = row_valid && space;
  assign read_set = row_base ^ SetWidth'(target_line);
  assign read_way = row_ways[target_line];
  assign read_half = target_beat[0];
  assign row_done = read_valid && read_grant && last_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_pending_q <= 1'b1;
      beat_q <= '0;
      s1_valid_q <= 1'b0;
      s1_meta_q <= '0;
      scale_q <= '0;
      bias_q <= '0;
    end else begin
      s1_valid_q <= read_valid && read_grant;
      if (read_valid && read_grant) begin
        s1_meta_q <= '{
            scale: scale_read,
            quant: quant,
            scale_word: scale_position[3:0],
            slot: row.slot,
            seq: row.seq,
            beat: beat_q,
            last: last_beat,
            weight: row.weight,
            epoch: row.epoch,
            reserved: row.reserved
        };
        if (scale_read) begin
          scale_pending_q <= 1'b0;
        end else if (last_beat) begin
          scale_pending_q <= 1'b1;
          beat_q <= '0;
        end else begin
          scale_pending_q <= 1'b0;
          beat_q <= beat_q + 1'b1;
        end
      end
      if (s1_valid_q && s1_meta_q.scale) begin
        scale_q <= read_data[{s1_meta_q.scale_word, 5'd0}+:16];
        bias_q  <= read_data[{s1_meta_q.scale_word, 5'd16}+:16];
      end
    end
  end

  always_comb begin
    push_valid = s1_valid_q && !s1_meta_q.scale;
    push_beat.slot = s1_meta_q.slot;
    push_beat.seq = s1_meta_q.seq;
    push_beat.beat = s1_meta_q.beat;
    push_beat.last = s1_meta_q.last;
    push_beat.error = 1'b0;
    push_beat.weight = s1_meta_q.weight;
    push_beat.scale = s1_meta_q.quant ? scale_q : '0;
    push_beat.bias = s1_meta_q.quant ? bias_q : '0;
    push_beat.epoch = s1_meta_q.epoch;
    push_beat.reserved = s1_meta_q.reserved;
    push_beat.cached = 1'b1;
    push_beat.data = read_data;
  end

  mrb_fifo #(
      .T             (pipe_beat_t),
      .Depth         (HitDepth),
      .PushNeverWaits(1'b1)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (push_beat),
      .push_valid(push_valid),
      .push_ready(),
      .pop_data  (hit),
      .pop_valid (hit_valid),
      .pop_ready (hit_ready),
      .count     (fifo_count)
  );

`ifndef SYNTHESIS
  mrb_cache_reader_hit_stable :
  assert property (@(posedge clk) disable iff (!rst_n) hit_valid && !hit_ready |=> hit_valid && $stable(
      hit
  ));
  mrb_cache_reader_beats_known :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> row.beats != '0);
`endif

endmodule

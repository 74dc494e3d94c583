module mrb_axim_resp
  import mrb_pkg::*;
  import mrb_axim_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input  logic       clk,
    input  logic       rst_n,
    input  axi_r_t     r,
    input  logic       r_valid,
    output logic       r_ready,
    output logic       ctx_read,
    output axi_id_t    ctx_read_id,
    input  axim_ctx_t  ctx,
    input  logic       alloc_valid,
    input  axi_id_t    alloc_id,
    output logic       beat_valid,
    output pipe_beat_t beat,
    input  logic       beat_ready,
    output logic       fill_valid,
    output fill_beat_t fill,
    output logic       aux_beat_valid,
    output aux_beat_t  aux_beat,
    output logic       opt_beat_valid,
    output opt_beat_t  opt_beat,
    output logic       beat_event,
    output logic       free_valid,
    output axi_id_t    free_id
);

  localparam int unsigned Ids = Cfg.read_ids;
  localparam int unsigned SkidDepth = 4;
  localparam int unsigned SkidCountWidth = $clog2(SkidDepth + 1);
  localparam int unsigned ScaleWidth = 32;

  typedef struct packed {
    axi_id_t id;
    logic [ScaleWidth-1:0] value;
  } scale_entry_t;

  logic accept;
  logic s1_valid_q;
  axi_r_t s1_q;
  axim_progress_t progress_q[Ids];
  axim_progress_t progress;
  logic [ScaleWidth-1:0] scale_rdata;
  logic [ScaleWidth-1:0] scale;
  logic scale_write;
  logic [ScaleWidth-1:0] scale_word;
  logic recent_valid_q;
  scale_entry_t recent_q;

  logic is_scale;
  logic beat_error;
  logic last_beat;
  logic push;
  pipe_beat_t push_beat;
  logic [SkidCountWidth-1:0] skid_count;
  logic fill_valid_q;
  fill_beat_t fill_q;
  logic aux_valid_q;
  aux_beat_t aux_q;
  logic opt_valid_q;
  opt_beat_t opt_q;
  logic live_q;

  // RREADY stays low in reset and until the cycle after the synchronized release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // accept only what the skid buffer can hold, counting the beat in flight
  assign r_ready = live_q && 32'(skid_count) + 32'(s1_valid_q) < SkidDepth;
  assign accept = r_valid && r_ready;
  assign ctx_read = accept;
  assign ctx_read_id = r.id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) s1_q <= r;
  end

  // route the beat by its context
  assign progress = progress_q[s1_q.id];
  assign beat_error = progress.error || s1_q.resp[1];
  assign is_scale = ctx.quant && !progress.scale_done;
  assign last_beat = progress.count == ctx.beats - 1'b1;
  assign scale_word = s1_q.data[ScaleWidth*ctx.scale_word+:ScaleWidth];
  assign scale_write = s1_valid_q && is_scale;

  // a scale written in the previous cycle is not yet readable from the RAM
  assign scale = recent_valid_q && recent_q.id == s1_q.id ? recent_q.value : scale_rdata;

  mrb_ram_1r1w #(
      .Width(ScaleWidth),
      .Depth(Ids)
  ) u_scale (
      .clk         (clk),
      .read_enable (accept),
      .read_addr   (r.id),
      .rdata       (scale_rdata),
      .write_enable(scale_write),
      .write_addr  (s1_q.id),
      .wdata       (scale_word)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid_q <= 1'b0;
      recent_q <= '0;
    end else begin
      recent_valid_q <= scale_write;
      if (scale_write) recent_q <= '{id: s1_q.id, value: scale_word};
    end
  end

  // per-ID progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < Ids; id++) progress_q[id] <= '0;
    end else begin
      if (s1_valid_q) begin
        progress_q[s1_q.id].error <= beat_error;
        if (is_scale) begin
          progress_q[s1_q.id].scale_done <= 1'b1;
        end else begin
          progress_q[s1_q.id].count <= progress.count + 1'b1;
        end
      end
      if (alloc_valid) progress_q[alloc_id] <= '0;
    end
  end

  assign free_valid = s1_valid_q && !is_scale && last_beat;
  assign free_id = s1_q.id;

  // data beats for the pool
  always_comb begin
    push_beat = '0;
    push_beat.slot = ctx.slot;
    push_beat.seq = ctx.seq;
    push_beat.beat = beat_idx_t'(progress.count);
    push_beat.last = last_beat;
    push_beat.error = beat_error;
    push_beat.weight = ctx.weight;
    push_beat.scale = ctx.quant ? scale[15:0] : '0;
    push_beat.bias = ctx.quant ? scale[31:16] : '0;
    push_beat.epoch = ctx.epoch;
    push_beat.reserved = ctx.reserved;
    push_beat.cached = 1'b0;
    push_beat.data = s1_q.data;
  end

  assign push = s1_valid_q && !ctx.aux && !ctx.opt && ctx.deliver && !is_scale;

  mrb_fifo #(
      .T             (pipe_beat_t),
      .Depth         (SkidDepth),
      .PushNeverWaits(1'b1)
  ) u_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (push_beat),
      .push_valid(push),
      .push_ready(),
      .pop_data  (beat),
      .pop_valid (beat_valid),
      .pop_ready (beat_ready),
      .count     (skid_count)
  );

  // fills, auxiliary and optimizer beats never wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
      aux_valid_q  <= 1'b0;
      opt_valid_q  <= 1'b0;
      beat_event   <= 1'b0;
    end else begin
      fill_valid_q <= s1_valid_q && !ctx.aux && !ctx.opt && ctx.fill;
      aux_valid_q  <= s1_valid_q && ctx.aux;
      opt_valid_q  <= s1_valid_q && ctx.opt;
      beat_event   <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      fill_q.fill_idx <= ctx.fill_idx;
      fill_q.beat <= is_scale ? ctx.scale_beat : beat_idx_t'(progress.count);
      fill_q.last <= !is_scale && last_beat;
      fill_q.error <= beat_error;
      fill_q.data <= s1_q.data;
      aux_q.tag <= ctx.tag;
      aux_q.beat <= 2'(progress.count);
      aux_q.last <= last_beat;
      aux_q.error <= beat_error;
      aux_q.data <= s1_q.data;
      opt_q.tag <= opt_tag_t'(ctx.tag);
      opt_q.beat <= beat_idx_t'(progress.count);
      opt_q.last <= last_beat;
      opt_q.error <= beat_error;
      opt_q.data <= s1_q.data;
    end
  end

  assign fill_valid = fill_valid_q;
  assign fill = fill_q;
  assign aux_beat_valid = aux_valid_q;
  assign aux_beat = aux_q;
  assign opt_beat_valid = opt_valid_q;
  assign opt_beat = opt_q;

`ifndef SYNTHESIS
  mrb_axim_resp_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_ready |=> beat_valid &&
                   $stable(
      beat
  ));
  mrb_axim_resp_last_matches :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q && !is_scale && last_beat |->
                   s1_q.last);
  mrb_axim_resp_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q && !is_scale |->
                   progress.count < ctx.beats);
  mrb_axim_resp_scale_single :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q && is_scale |-> s1_q.last);
`endif

endmodule

module mrb_axim_issue
  import mrb_pkg::*;
  import mrb_axim_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      miss_valid,
    input  mem_req_t  miss,
    output logic      miss_ready,
    input  logic      aux_req_valid,
    input  aux_req_t  aux_req,
    output logic      aux_req_ready,
    input  logic      opt_read_valid,
    input  opt_read_t opt_read,
    output logic      opt_read_ready,
    output axi_ax_t   ar,
    output logic      ar_valid,
    input  logic      ar_ready,
    output logic      ctx_write,
    output axi_id_t   ctx_id,
    output axim_ctx_t ctx,
    input  logic      free_valid,
    input  axi_id_t   free_id
);

  localparam int unsigned Ids = Cfg.read_ids;
  localparam int unsigned FreshWidth = $clog2(Ids + 1);
  localparam int unsigned BurstDepth = 4;
  localparam int unsigned NumSources = 3;
  localparam int unsigned SourceMiss = 0;
  localparam int unsigned SourceAux = 1;
  localparam int unsigned SourceOpt = 2;

  logic [FreshWidth-1:0] fresh_q;
  logic fresh_left;
  logic recycle_valid;
  axi_id_t recycle_id;
  logic recycle_pop;
  logic id_available;
  axi_id_t next_id;

  logic [NumSources-1:0] request;
  logic [NumSources-1:0] grant;
  logic grant_valid;
  logic accept;

  axim_burst_t burst_d;
  logic burst_push_ready;
  axim_burst_t head;
  logic head_valid;
  logic head_pop;

  logic [11:0] data_bytes;
  logic scale_done_q;
  beat_count_t issued_q;
  axi_ax_t ar_q;
  axi_ax_t next_ar;
  logic ar_valid_q;
  logic load;

  // ID supply: every ID once after reset, then the returned ones
  assign fresh_left = fresh_q != FreshWidth'(Ids);
  assign id_available = fresh_left || recycle_valid;
  assign next_id = fresh_left ? axi_id_t'(fresh_q) : recycle_id;
  assign recycle_pop = accept && !fresh_left;

  mrb_fifo #(
      .T             (axi_id_t),
      .Depth         (Ids),
      .PushNeverWaits(1'b1)
  ) u_recycle (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (free_id),
      .push_valid(free_valid),
      .push_ready(),
      .pop_data  (recycle_id),
      .pop_valid (recycle_valid),
      .pop_ready (recycle_pop),
      .count     ()
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (accept && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // row misses, auxiliary reads and optimizer reads share the port round robin
  assign request = {opt_read_valid, aux_req_valid, miss_valid};

  mrb_rr_arb #(
      .Width(NumSources)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (accept),
      .grant      (grant),
      .grant_index(),
      .grant_valid(grant_valid)
  );

  assign accept = grant_valid && id_available && burst_push_ready;
  assign miss_ready = grant[SourceMiss] && id_available && burst_push_ready;
  assign aux_req_ready = grant[SourceAux] && id_available && burst_push_ready;
  assign opt_read_ready = grant[SourceOpt] && id_available && burst_push_ready;

  // context and burst plan of the accepted request
  assign data_bytes = row_data_bytes(miss.fmt, miss.dim);

  always_comb begin
    ctx = '0;
    burst_d = '0;
    burst_d.id = next_id;
    if (grant[SourceOpt]) begin
      ctx.opt = 1'b1;
      ctx.tag = 10'(opt_read.tag);
      ctx.beats = opt_read.beats;
      burst_d.addr = {opt_read.addr[AddrWidth-1:BeatShift], BeatShift'(0)};
      burst_d.beats = opt_read.beats;
    end else if (grant[SourceAux]) begin
      ctx.aux = 1'b1;
      ctx.tag = aux_req.tag;
      ctx.beats = beat_count_t'(aux_req.beats);
      burst_d.addr = {aux_req.addr[AddrWidth-1:BeatShift], BeatShift'(0)};
      burst_d.beats = beat_count_t'(aux_req.beats);
    end else begin
      ctx.deliver = miss.deliver;
      ctx.fill = miss.fill;
      ctx.fill_idx = miss.fill_idx;
      ctx.slot = miss.slot;
      ctx.seq = miss.seq;
      ctx.weight = miss.weight;
      ctx.epoch = miss.epoch;
      ctx.reserved = miss.reserved;
      ctx.beats = miss.beats;
      ctx.quant = fmt_is_quant(miss.fmt);
      ctx.scale_beat = beat_idx_t'(data_bytes[11:BeatShift]);
      ctx.scale_word = data_bytes[BeatShift-1:2];
      burst_d.addr = {miss.addr[AddrWidth-1:BeatShift], BeatShift'(0)};
      burst_d.beats = miss.beats;
      burst_d.quant = ctx.quant;
      burst_d.scale_addr = burst_d.addr + AddrWidth'({data_bytes[11:BeatShift], BeatShift'(0)});
    end
  end

  assign ctx_write = accept;
  assign ctx_id = next_id;

  mrb_fifo #(
      .T    (axim_burst_t),
      .Depth(BurstDepth)
  ) u_bursts (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_data (burst_d),
      .push_valid(accept),
      .push_ready(burst_push_ready),
      .pop_data  (head),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .count     ()
  );

  // cut the head request into bursts, the scale beat first
  always_comb begin
    addr_t                     address;
    beat_count_t               remaining;
    logic        [BeatShift:0] to_page;
    beat_count_t               length;
    logic                      scale_phase;
    address = head.addr + AddrWidth'({issued_q, BeatShift'(0)});
    remaining = head.beats - issued_q;
    to_page = (BeatShift + 1)'(PageBeats) - (BeatShift + 1)'(address[11:BeatShift]);
    length = remaining;
    if (length > beat_count_t'(Cfg.max_burst_beats)) length = beat_count_t'(Cfg.max_burst_beats);
    if ((BeatShift + 1)'(length) > to_page) length = beat_count_t'(to_page);
    scale_phase = head.quant && !scale_done_q;

    load = head_valid && (!ar_valid_q || ar_ready);
    head_pop = load && !scale_phase && length == remaining;

    ar = ar_q;
    ar_valid = ar_valid_q;
    next_ar = '0;
    next_ar.id = head.id;
    next_ar.addr = scale_phase ? head.scale_addr : address;
    next_ar.len = scale_phase ? 8'd0 : 8'(length - 1'b1);
    next_ar.size = 3'(BeatShift);
    next_ar.burst = AxiBurstIncr;
    next_ar.cache = 4'b0011;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      scale_done_q <= 1'b0;
      issued_q <= '0;
    end else begin
      if (load) begin
        ar_valid_q <= 1'b1;
      end else if (ar_ready) begin
        ar_valid_q <= 1'b0;
      end
      if (head_pop) begin
        scale_done_q <= 1'b0;
        issued_q <= '0;
      end else if (load && head.quant && !scale_done_q) begin
        scale_done_q <= 1'b1;
      end else if (load) begin
        issued_q <= issued_q + beat_count_t'(next_ar.len) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) ar_q <= next_ar;
  end

`ifndef SYNTHESIS
  mrb_axim_issue_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ));
  mrb_axim_issue_no_page_cross :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |->
                   32'(ar.addr[11:0]) + 64 * (32'(ar.len) + 1) <= 4096);
  mrb_axim_issue_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |->
                   32'(ar.len) < Cfg.max_burst_beats);
  mrb_axim_issue_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({opt_read_ready, aux_req_ready, miss_ready}));
  mrb_axim_issue_opt_stable :
  assert property (@(posedge clk) disable iff (!rst_n) opt_read_valid && !opt_read_ready |=>
                   opt_read_valid && $stable(opt_read));
  mrb_axim_issue_opt_beats :
  assert property (@(posedge clk) disable iff (!rst_n) opt_read_valid |->
                   opt_read.beats != '0 && 32'(opt_read.beats) <= MaxRowBeats);
  mrb_axim_issue_scale_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) miss_valid && fmt_is_quant(
      miss.fmt
  ) |-> data_bytes[1:0] == '0);
  mrb_axim_issue_head_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head.beats != '0);
  mrb_axim_issue_miss_stable :
  assert property (@(posedge clk) disable iff (!rst_n) miss_valid && !miss_ready |=> miss_valid);
  mrb_axim_issue_aux_stable :
  assert property (@(posedge clk) disable iff (!rst_n) aux_req_valid && !aux_req_ready |=>
                   aux_req_valid);
`endif

endmodule

module mrb_fetch_desc
  import mrb_pkg::*;
  import mrb_fetch_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter bit Train = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  queue_cfg_t [MaxQueues-1:0] queue_cfg,
    input  ring_idx_t  [MaxQueues-1:0] queue_consumer,
    input  logic       [MaxQueues-1:0] job_pending,
    output logic                       job_take_valid,
    output queue_t                     job_take_queue,
    input  logic       [MaxQueues-1:0] queue_idle,
    output logic       [ NumPorts-1:0] req_valid,
    output aux_req_t   [ NumPorts-1:0] req,
    input  logic       [ NumPorts-1:0] req_take,
    input  logic       [ NumPorts-1:0] beat_valid,
    input  aux_beat_t  [ NumPorts-1:0] beat,
    output logic                       load_valid,
    output queue_t                     load_queue,
    output logic                       desc_valid,
    output queue_t                     desc_queue,
    output job_desc_t                  desc,
    output logic                       desc_bad,
    output logic                       desc_error,
    output ring_idx_t                  desc_ring_index,
    output logic       [ NumPorts-1:0] ahead_valid,
    output queue_t     [ NumPorts-1:0] ahead_queue,
    output addr_t      [ NumPorts-1:0] ahead_offsets_addr,
    output logic       [ NumPorts-1:0] ahead_off64
);

  localparam int unsigned DescDepth = MaxQueues / NumPorts;
  localparam int unsigned DescAddrWidth = $clog2(DescDepth);
  localparam int unsigned DescHighWidth = 128 + AddrWidth;

  // the next descriptor of a queue, read while its current job runs
  typedef enum logic [1:0] {
    NextEmpty = 2'd0,
    NextWait  = 2'd1,
    NextTake  = 2'd2,
    NextReady = 2'd3
  } next_state_e;

  typedef logic [DescAddrWidth-1:0] desc_addr_t;
  typedef logic [DescHighWidth-1:0] desc_high_t;

  next_state_e [  MaxQueues-1:0]                next_state_q;
  ring_idx_t   [  MaxQueues-1:0]                next_ring_index_q;
  logic        [  MaxQueues-1:0]                next_error_q;

  logic        [   NumPorts-1:0][MaxQueues-1:0] read_request;
  queue_t      [   NumPorts-1:0]                read_queue;
  logic        [   NumPorts-1:0]                read_any;

  logic        [   NumPorts-1:0]                low_write;
  desc_addr_t  [   NumPorts-1:0]                write_addr;
  data_t       [   NumPorts-1:0]                low_rdata;
  desc_high_t  [   NumPorts-1:0]                high_rdata;
  logic        [2*DataWidth-1:0]                load_raw;
  logic                                         load_op_ok;
  job_desc_t   [   NumPorts-1:0]                first_beat;

  logic        [  MaxQueues-1:0]                take_request;
  queue_t                                       take_pick;
  logic                                         take_any;
  logic        [  MaxQueues-1:0]                load_request;

  // reads, queue q on port q mod 2
  for (genvar p = 0; p < NumPorts; p++) begin : g_read
    always_comb begin
      for (int q = 0; q < MaxQueues; q++) begin
        read_request[p][q] = (q % NumPorts == p) && next_state_q[q] == NextEmpty &&
            job_pending[q] && !(job_take_valid && job_take_queue == queue_t'(q));
      end
    end

    mrb_rr_arb #(
        .Width(MaxQueues)
    ) u_read_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (read_request[p]),
        .advance    (req_take[p]),
        .grant      (),
        .grant_index(read_queue[p]),
        .grant_valid(read_any[p])
    );

    always_comb begin
      logic [AddrWidth-1:0] slot_offset;
      logic [15:0] ring_mask;
      ring_mask = 16'((32'd1 << queue_cfg[read_queue[p]].ring_log2) - 1);
      slot_offset = AddrWidth'(queue_consumer[read_queue[p]] & ring_mask) << 7;
      req_valid[p] = read_any[p];
      req[p].addr = {queue_cfg[read_queue[p]].ring_base[AddrWidth-1:7], 7'h00} + slot_offset;
      req[p].beats = 3'd2;
      req[p].tag = job_tag(TagDesc, 1'b0, read_queue[p]);
    end

    // the first beat names the offsets, so their first line can be read at once
    assign first_beat[p] = job_desc_decode({DataWidth'(0), beat[p].data});
    assign ahead_valid[p] = beat_valid[p] && beat[p].beat == 2'd0 && !beat[p].error &&
        first_beat[p].num_bags != '0;
    assign ahead_queue[p] = beat[p].tag[QueueWidth-1:0];
    assign ahead_offsets_addr[p] = first_beat[p].offsets_addr;
    assign ahead_off64[p] = first_beat[p].off64;
  end

  // store, one line pair per queue on its own port
  for (genvar p = 0; p < NumPorts; p++) begin : g_store
    assign write_addr[p] = desc_addr_t'(beat[p].tag[QueueWidth-1:1]);
    assign low_write[p]  = beat_valid[p] && beat[p].beat == 2'd0;

    mrb_ram_1r1w #(
        .Width(DataWidth),
        .Depth(DescDepth)
    ) u_low (
        .clk         (clk),
        .read_enable (load_valid && load_queue[0] == 1'(p)),
        .read_addr   (desc_addr_t'(load_queue[QueueWidth-1:1])),
        .rdata       (low_rdata[p]),
        .write_enable(low_write[p]),
        .write_addr  (write_addr[p]),
        .wdata       (beat[p].data)
    );

    if (Train) begin : g_high
      mrb_ram_1r1w #(
          .Width(DescHighWidth),
          .Depth(DescDepth)
      ) u_high (
          .clk         (clk),
          .read_enable (load_valid && load_queue[0] == 1'(p)),
          .read_addr   (desc_addr_t'(load_queue[QueueWidth-1:1])),
          .rdata       (high_rdata[p]),
          .write_enable(beat_valid[p] && beat[p].beat == 2'd1),
          .write_addr  (write_addr[p]),
          .wdata       (beat[p].data[DescHighWidth-1:0])
      );
    end else begin : g_no_high
      assign high_rdata[p] = '0;
    end
  end

  // take pulses, and loads of taken descriptors into idle queues
  always_comb begin
    for (int q = 0; q < MaxQueues; q++) begin
      take_request[q] = next_state_q[q] == NextTake;
      load_request[q] = next_state_q[q] == NextReady && queue_idle[q];
    end
  end

  mrb_rr_arb #(
      .Width(MaxQueues)
  ) u_take_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (take_request),
      .advance    (1'b1),
      .grant      (),
      .grant_index(take_pick),
      .grant_valid(take_any)
  );

  mrb_rr_arb #(
      .Width(MaxQueues)
  ) u_load_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (load_request),
      .advance    (1'b1),
      .grant      (),
      .grant_index(load_queue),
      .grant_valid(load_valid)
  );

  // fields, one cycle after the load
  always_comb begin
    load_raw = '0;
    load_raw[DataWidth-1:0] = low_rdata[desc_queue[0]];
    load_raw[DataWidth+:DescHighWidth] = high_rdata[desc_queue[0]];
    desc = job_desc_decode(load_raw);
    load_op_ok = desc.op == OpLookup || (Train && desc.op == OpGrad);
    desc_bad = !load_op_ok || 32'(desc.table_id) >= Cfg.num_tables ||
        load_raw[63:32] > 32'(MaxBags) || desc.oor == 2'd3 ||
        (desc.op == OpLookup && desc.out_fmt == 2'd3) ||
        (desc.op == OpGrad && desc.pool == PoolMax);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_state_q <= '{default: NextEmpty};
      next_ring_index_q <= '0;
      next_error_q <= '0;
      job_take_valid <= 1'b0;
      job_take_queue <= '0;
      desc_valid <= 1'b0;
      desc_queue <= '0;
      desc_error <= 1'b0;
      desc_ring_index <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (req_valid[p] && req_take[p]) begin
          next_state_q[read_queue[p]] <= NextWait;
          next_ring_index_q[read_queue[p]] <= queue_consumer[read_queue[p]];
        end
        if (beat_valid[p]) begin
          automatic queue_t q = beat[p].tag[QueueWidth-1:0];
          if (beat[p].beat == 2'd0) next_error_q[q] <= beat[p].error;
          else next_error_q[q] <= next_error_q[q] || beat[p].error;
          if (beat[p].last) next_state_q[q] <= NextTake;
        end
      end

      // the take advances the consumer
      job_take_valid <= take_any;
      job_take_queue <= take_pick;
      if (take_any) next_state_q[take_pick] <= NextReady;

      desc_valid <= load_valid;
      if (load_valid) begin
        next_state_q[load_queue] <= NextEmpty;
        desc_queue <= load_queue;
        desc_error <= next_error_q[load_queue];
        desc_ring_index <= next_ring_index_q[load_queue];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NumPorts; p++) begin : g_assert
    mrb_fetch_desc_beat_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[p] |-> next_state_q[beat[p].tag[QueueWidth-1:0]] == NextWait);
    mrb_fetch_desc_beat_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[p] |-> 32'(beat[p].tag[0]) == p);
  end
  mrb_fetch_desc_load_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid |-> next_state_q[load_queue] == NextReady && queue_idle[load_queue]);
`endif

endmodule

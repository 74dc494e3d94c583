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
    output logic       [ NumPorts-1:0] req_valid,
    output aux_req_t   [ NumPorts-1:0] req,
    input  logic       [ NumPorts-1:0] req_take,
    input  logic       [ NumPorts-1:0] beat_valid,
    input  aux_beat_t  [ NumPorts-1:0] beat,
    input  logic       [MaxQueues-1:0] queue_idle,
    output logic                       load_start,
    output queue_t                     load_start_queue,
    output ring_idx_t                  load_ring_index,
    output logic                       load_error,
    output logic                       load_valid,
    output queue_t                     load_queue,
    output job_desc_t                  load_desc,
    output logic                       load_bad
);

  localparam int unsigned NumQueues = Cfg.num_queues;
  localparam int unsigned PickWidth = NumQueues > 1 ? $clog2(NumQueues) : 1;
  localparam int unsigned DescDepth = (NumQueues + NumPorts - 1) / NumPorts;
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

  next_state_e [  NumQueues-1:0]                next_state_q;
  ring_idx_t   [  NumQueues-1:0]                next_ring_index_q;
  logic        [  NumQueues-1:0]                next_error_q;

  logic        [  NumQueues-1:0]                desc_wanted;
  logic        [   NumPorts-1:0][NumQueues-1:0] desc_request;
  logic        [   NumPorts-1:0][NumQueues-1:0] desc_grant;
  logic        [   NumPorts-1:0][PickWidth-1:0] desc_index;
  queue_t      [   NumPorts-1:0]                desc_queue;
  logic        [   NumPorts-1:0]                desc_any;
  logic        [   NumPorts-1:0]                pick_load;
  logic        [   NumPorts-1:0]                pick_valid_q;
  logic        [   NumPorts-1:0][NumQueues-1:0] pick_hot_q;
  queue_t      [   NumPorts-1:0]                pick_queue_q;
  addr_t       [   NumPorts-1:0]                pick_addr;
  addr_t       [   NumPorts-1:0]                pick_addr_q;

  logic        [  NumQueues-1:0]                load_request;
  logic        [  PickWidth-1:0]                load_index;
  queue_t                                       load_pick;
  logic                                         load_any;
  logic                                         l1_valid_q;
  queue_t                                       l1_queue_q;
  logic        [   NumPorts-1:0]                desc_low_write;
  desc_addr_t  [   NumPorts-1:0]                desc_write_addr;
  data_t       [   NumPorts-1:0]                desc_low_rdata;
  desc_high_t  [   NumPorts-1:0]                desc_high_rdata;
  logic        [2*DataWidth-1:0]                load_raw;
  logic                                         load_op_ok;

  logic        [  NumQueues-1:0]                take_request;
  logic        [  PickWidth-1:0]                take_index;
  queue_t                                       take_pick;
  logic                                         take_any;

  // queues that want a descriptor read in this cycle
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      desc_wanted[q] = next_state_q[q] == NextEmpty && job_pending[q] &&
          !(job_take_valid && job_take_queue == queue_t'(q));
    end
  end

  // Each port picks its next read a cycle ahead and registers the queue and the address, so
  // job_pending reaches the request only through the check of the registered pick. A pick whose
  // queue no longer wants a read is dropped and picked again.
  for (genvar p = 0; p < NumPorts; p++) begin : g_desc
    assign req_valid[p] = pick_valid_q[p] && (pick_hot_q[p] & desc_wanted) != '0;
    assign pick_load[p] = !req_valid[p] || req_take[p];

    always_comb begin
      for (int q = 0; q < NumQueues; q++) begin
        desc_request[p][q] = (q % NumPorts == p) && desc_wanted[q] &&
            !(pick_valid_q[p] && pick_hot_q[p][q]);
      end
    end

    mrb_rr_arb #(
        .Width(NumQueues)
    ) u_desc_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (desc_request[p]),
        .advance    (pick_load[p]),
        .grant      (desc_grant[p]),
        .grant_index(desc_index[p]),
        .grant_valid(desc_any[p])
    );

    assign desc_queue[p] = queue_t'(desc_index[p]);

    always_comb begin
      logic [AddrWidth-1:0] slot_offset;
      logic [15:0] ring_mask;
      ring_mask = 16'((32'd1 << queue_cfg[desc_queue[p]].ring_log2) - 1);
      slot_offset = AddrWidth'(queue_consumer[desc_queue[p]] & ring_mask) << 7;
      pick_addr[p] = {queue_cfg[desc_queue[p]].ring_base[AddrWidth-1:7], 7'h00} + slot_offset;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pick_valid_q[p] <= 1'b0;
        pick_hot_q[p]   <= '0;
        pick_queue_q[p] <= '0;
        pick_addr_q[p]  <= '0;
      end else if (pick_load[p]) begin
        pick_valid_q[p] <= desc_any[p];
        pick_hot_q[p]   <= desc_grant[p];
        pick_queue_q[p] <= desc_queue[p];
        pick_addr_q[p]  <= pick_addr[p];
      end
    end

    always_comb begin
      req[p].addr  = pick_addr_q[p];
      req[p].beats = 3'd2;
      req[p].tag   = job_tag(TagDesc, 1'b0, pick_queue_q[p]);
    end
  end

  // descriptor store, one line pair per queue on its own port
  for (genvar p = 0; p < NumPorts; p++) begin : g_store
    assign desc_write_addr[p] = desc_addr_t'(beat[p].tag[QueueWidth-1:1]);
    assign desc_low_write[p]  = beat_valid[p] && beat[p].beat == 2'd0;

    mrb_ram_1r1w #(
        .Width(DataWidth),
        .Depth(DescDepth)
    ) u_desc_low (
        .clk         (clk),
        .read_enable (load_any && load_pick[0] == 1'(p)),
        .read_addr   (desc_addr_t'(load_pick[QueueWidth-1:1])),
        .rdata       (desc_low_rdata[p]),
        .write_enable(desc_low_write[p]),
        .write_addr  (desc_write_addr[p]),
        .wdata       (beat[p].data)
    );

    if (Train) begin : g_high
      mrb_ram_1r1w #(
          .Width(DescHighWidth),
          .Depth(DescDepth)
      ) u_desc_high (
          .clk         (clk),
          .read_enable (load_any && load_pick[0] == 1'(p)),
          .read_addr   (desc_addr_t'(load_pick[QueueWidth-1:1])),
          .rdata       (desc_high_rdata[p]),
          .write_enable(beat_valid[p] && beat[p].beat == 2'd1),
          .write_addr  (desc_write_addr[p]),
          .wdata       (beat[p].data[DescHighWidth-1:0])
      );
    end else begin : g_no_high
      assign desc_high_rdata[p] = '0;
    end
  end

  // job take pulses, and loads of taken descriptors into idle queues
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      take_request[q] = next_state_q[q] == NextTake;
      load_request[q] = next_state_q[q] == NextReady && queue_idle[q];
    end
  end

  mrb_rr_arb #(
      .Width(NumQueues)
  ) u_load_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (load_request),
      .advance    (1'b1),
      .grant      (),
      .grant_index(load_index),
      .grant_valid(load_any)
  );

  mrb_rr_arb #(
      .Width(NumQueues)
  ) u_take_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (take_request),
      .advance    (1'b1),
      .grant      (),
      .grant_index(take_index),
      .grant_valid(take_any)
  );

  assign load_pick = queue_t'(load_index);
  assign take_pick = queue_t'(take_index);

  assign load_start = load_any;
  assign load_start_queue = load_pick;
  assign load_ring_index = next_ring_index_q[load_pick];
  assign load_error = next_error_q[load_pick];

  // descriptor fields, one cycle after the load
  always_comb begin
    load_raw = '0;
    load_raw[DataWidth-1:0] = desc_low_rdata[l1_queue_q[0]];
    load_raw[DataWidth+:DescHighWidth] = desc_high_rdata[l1_queue_q[0]];
    load_desc = job_desc_decode(load_raw);
    load_op_ok = load_desc.op == OpLookup || (Train && load_desc.op == OpGrad);
    load_bad = !load_op_ok || 32'(load_desc.table_id) >= Cfg.num_tables ||
        load_raw[63:32] > 32'(MaxBags) || load_desc.oor == 2'd3 ||
        (load_desc.op == OpLookup && load_desc.out_fmt == 2'd3) ||
        (load_desc.op == OpGrad && load_desc.pool == PoolMax);
  end

  assign load_valid = l1_valid_q;
  assign load_queue = l1_queue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_state_q <= '{default: NextEmpty};
      next_ring_index_q <= '0;
      next_error_q <= '0;
      l1_valid_q <= 1'b0;
      l1_queue_q <= '0;
      job_take_valid <= 1'b0;
      job_take_queue <= '0;
    end else begin
      // descriptor read issue and return
      for (int p = 0; p < NumPorts; p++) begin
        if (req_valid[p] && req_take[p]) begin
          next_state_q[pick_queue_q[p]] <= NextWait;
          next_ring_index_q[pick_queue_q[p]] <= queue_consumer[pick_queue_q[p]];
        end
        if (beat_valid[p]) begin
          automatic queue_t q = beat[p].tag[QueueWidth-1:0];
          if (beat[p].beat == 2'd0) next_error_q[q] <= beat[p].error;
          else next_error_q[q] <= next_error_q[q] || beat[p].error;
          if (beat[p].last) next_state_q[q] <= NextTake;
        end
      end

      // take, which advances the consumer
      job_take_valid <= take_any;
      job_take_queue <= take_pick;
      if (take_any) next_state_q[take_pick] <= NextReady;

      l1_valid_q <= load_any;
      if (load_any) begin
        l1_queue_q <= load_pick;
        next_state_q[load_pick] <= NextEmpty;
      end
    end
  end

`ifndef SYNTHESIS
  addr_t [NumPorts-1:0] expected_addr;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      queue_t q;
      q = pick_queue_q[p];
      expected_addr[p] = {queue_cfg[q].ring_base[AddrWidth-1:7], 7'h00} +
          (AddrWidth'(queue_consumer[q] & 16'((32'd1 << queue_cfg[q].ring_log2) - 1)) << 7);
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_assert
    mrb_fetch_desc_beat_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[p] |-> next_state_q[beat[p].tag[QueueWidth-1:0]] == NextWait);
    mrb_fetch_desc_take_valid :
    assert property (@(posedge clk) disable iff (!rst_n) req_take[p] |-> req_valid[p]);
    mrb_fetch_desc_pick_hot :
    assert property (@(posedge clk) disable iff (!rst_n)
        pick_valid_q[p] |-> pick_hot_q[p] == NumQueues'(1) << pick_queue_q[p] &&
        32'(pick_queue_q[p]) % NumPorts == p);
    // the registered address is still that of the queue's consumer
    mrb_fetch_desc_pick_addr :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[p] |-> pick_addr_q[p] == expected_addr[p]);
  end
`endif

endmodule

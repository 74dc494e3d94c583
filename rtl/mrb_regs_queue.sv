module mrb_regs_queue
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter bit Train = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input queue_t read_queue,
    input logic [7:0] read_offset,
    output logic [31:0] read_value,
    output logic read_mapped,
    output logic write_allowed,
    input logic write_valid,
    input queue_t write_queue,
    input logic [7:0] write_offset,
    input logic [31:0] wdata,
    input logic [Cfg.num_queues-1:0] done_set,
    input err_code_e done_error,
    input logic [31:0] done_bad_bag,
    input logic [31:0] done_tag,
    output logic [Cfg.num_queues-1:0] err_summary,
    output queue_cfg_t [MaxQueues-1:0] queue_cfg,
    output ring_idx_t [MaxQueues-1:0] queue_producer,
    input ring_idx_t [MaxQueues-1:0] queue_consumer,
    output logic [MaxQueues-1:0] queue_intake_hold,
    input logic [MaxQueues-1:0] queue_busy
);

  localparam int unsigned NumQueues = Cfg.num_queues;
  localparam int unsigned QueueIndexWidth = NumQueues > 1 ? $clog2(NumQueues) : 1;

  logic [NumQueues-1:0][31:0] ring_base_lo_q;
  logic [NumQueues-1:0][15:0] ring_base_hi_q;
  logic [NumQueues-1:0][3:0] ring_log2_q;
  ring_idx_t [NumQueues-1:0] doorbell_q;
  logic [NumQueues-1:0] enable_q;
  logic [NumQueues-1:0] pause_q;
  logic [NumQueues-1:0][1:0] priority_q;
  logic [NumQueues-1:0][7:0] weight_q;
  logic [NumQueues-1:0][7:0] slot_cap_q;
  logic [NumQueues-1:0][31:0] cpl_count_q;
  err_code_e [NumQueues-1:0] err_code_q;
  logic [NumQueues-1:0][31:0] err_bag_q;
  logic [NumQueues-1:0][31:0] err_tag_q;
  logic [NumQueues-1:0][31:0] cpl_base_lo_q;
  logic [NumQueues-1:0][15:0] cpl_base_hi_q;
  ring_idx_t [NumQueues-1:0] cpl_producer_q;
  ring_idx_t [NumQueues-1:0] cpl_consumer_q;
  logic [NumQueues-1:0] idle_q;

  logic [NumQueues-1:0][3:0] ring_log2_next;
  ring_idx_t [NumQueues-1:0] cpl_consumer_next;
  ring_idx_t [NumQueues-1:0] seen_consumer_q;
  ring_idx_t [NumQueues-1:0] advanced_consumer_q;
  logic [NumQueues-1:0] seen_hold_q;
  logic [NumQueues-1:0] advanced_hold_q;

  logic [QueueIndexWidth-1:0] read_index;
  logic [QueueIndexWidth-1:0] write_index;
  logic [NumQueues-1:0] err_clear;
  logic [NumQueues-1:0] err_record;

  // the decode of mrb_regs passes only queues below the configured count
  assign read_index  = read_queue[QueueIndexWidth-1:0];
  assign write_index = write_queue[QueueIndexWidth-1:0];

  // read data and writable offsets
  always_comb begin
    read_value = '0;
    read_mapped = 1'b1;
    write_allowed = 1'b0;
    unique case (read_offset)
      QRingBaseLo: begin
        read_value = ring_base_lo_q[read_index];
        write_allowed = 1'b1;
      end
      QRingBaseHi: begin
        read_value = 32'(ring_base_hi_q[read_index]);
        write_allowed = 1'b1;
      end
      QRingSize: begin
        read_value = 32'(ring_log2_q[read_index]);
        write_allowed = 1'b1;
      end
      QDoorbell: begin
        read_value = 32'(doorbell_q[read_index]);
        write_allowed = 1'b1;
      end
      QConsumer: read_value = 32'(queue_consumer[read_index]);
      QConfig: begin
        read_value = {
          8'd0,
          slot_cap_q[read_index],
          weight_q[read_index],
          4'd0,
          priority_q[read_index],
          pause_q[read_index],
          enable_q[read_index]
        };
        write_allowed = 1'b1;
      end
      QCplCount: read_value = cpl_count_q[read_index];
      QErrStatus: begin
        read_value = 32'(err_code_q[read_index]);
        write_allowed = 1'b1;
      end
      QErrBag: read_value = err_bag_q[read_index];
      QErrTag: read_value = err_tag_q[read_index];
      QCplBaseLo: begin
        read_value = cpl_base_lo_q[read_index];
        write_allowed = 1'b1;
      end
      QCplBaseHi: begin
        read_value = 32'(cpl_base_hi_q[read_index]);
        write_allowed = 1'b1;
      end
      QCplProducer: read_value = 32'(cpl_producer_q[read_index]);
      QStatus: read_value = 32'(idle_q[read_index]);
      QCplConsumer: begin
        read_value = 32'(cpl_consumer_q[read_index]);
        write_allowed = 1'b1;
      end
      default: read_mapped = 1'b0;
    endcase
  end

  // ring size and completion consumer, ahead of the register for the intake hold
  always_comb begin
    ring_log2_next = ring_log2_q;
    cpl_consumer_next = cpl_consumer_q;
    if (write_valid && write_offset == QRingSize) begin
      ring_log2_next[write_index] = wdata > 32'(MaxRingLog2) ? 4'(MaxRingLog2) : wdata[3:0];
    end
    if (write_valid && write_offset == QCplConsumer && Train) begin
      cpl_consumer_next[write_index] = wdata[RingIdxWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_log2_q <= '0;
      cpl_consumer_q <= '0;
    end else begin
      ring_log2_q <= ring_log2_next;
      cpl_consumer_q <= cpl_consumer_next;
    end
  end

  // configuration writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      doorbell_q <= '0;
      enable_q <= '0;
      pause_q <= '0;
      priority_q <= '0;
      weight_q <= '0;
      slot_cap_q <= '0;
      cpl_base_lo_q <= '0;
      cpl_base_hi_q <= '0;
    end else if (write_valid) begin
      unique case (write_offset)
        QRingBaseLo: ring_base_lo_q[write_index] <= wdata;
        QRingBaseHi: ring_base_hi_q[write_index] <= wdata[15:0];
        QDoorbell: doorbell_q[write_index] <= wdata[RingIdxWidth-1:0];
        QConfig: begin
          enable_q[write_index] <= wdata[0];
          pause_q[write_index] <= wdata[1];
          priority_q[write_index] <= wdata[3:2];
          weight_q[write_index] <= wdata[15:8];
          slot_cap_q[write_index] <= wdata[23:16];
        end
        QCplBaseLo: cpl_base_lo_q[write_index] <= wdata;
        QCplBaseHi: cpl_base_hi_q[write_index] <= wdata[15:0];
        default: ;
      endcase
    end
  end

  // completions and the first error of each queue
  always_comb begin
    err_clear   = '0;
    err_record  = '0;
    err_summary = '0;
    for (int q = 0; q < NumQueues; q++) begin
      err_clear[q] = write_valid && write_offset == QErrStatus && write_queue == queue_t'(q);
      err_record[q] = done_set[q] && done_error != ErrNone &&
          (err_code_q[q] == ErrNone || err_clear[q]);
      err_summary[q] = err_code_q[q] != ErrNone;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_count_q <= '0;
      cpl_producer_q <= '0;
      err_code_q <= {NumQueues{ErrNone}};
      err_bag_q <= {NumQueues{NoBadBag}};
      err_tag_q <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        if (done_set[q]) cpl_count_q[q] <= cpl_count_q[q] + 1'b1;
        if (done_set[q] && Train) cpl_producer_q[q] <= cpl_producer_q[q] + 1'b1;
        if (err_record[q]) begin
          err_code_q[q] <= done_error;
          err_bag_q[q]  <= done_bad_bag;
          err_tag_q[q]  <= done_tag;
        end else if (err_clear[q]) begin
          err_code_q[q] <= ErrNone;
          err_bag_q[q]  <= NoBadBag;
          err_tag_q[q]  <= '0;
        end
      end
    end
  end

  // queues beyond the configured count stay disabled with an empty ring
  always_comb begin
    queue_cfg = '0;
    queue_producer = '0;
    for (int q = 0; q < NumQueues; q++) begin
      queue_producer[q] = doorbell_q[q];
      queue_cfg[q].enable = enable_q[q];
      queue_cfg[q].pause = pause_q[q];
      queue_cfg[q].priority_level = priority_q[q];
      queue_cfg[q].weight = weight_q[q];
      queue_cfg[q].slot_cap = slot_cap_q[q];
      queue_cfg[q].ring_log2 = ring_log2_q[q];
      queue_cfg[q].ring_base = {ring_base_hi_q[q], ring_base_lo_q[q][31:7], 7'd0};
      queue_cfg[q].cpl_base = {cpl_base_hi_q[q], cpl_base_lo_q[q][31:6], 6'd0};
    end
  end

  // A queue is idle once it is disabled, the scheduler holds nothing of it and every job taken
  // from its ring has completed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        idle_q[q] <= !enable_q[q] && !queue_busy[q] &&
            queue_consumer[q] == ring_idx_t'(cpl_count_q[q]);
      end
    end
  end

  // Job intake stops while every completion entry of the queue is spoken for, that is while
  // the consumer less CPL_CONSUMER has a bit set at or above ring_log2. The consumer arrives too
  // late for that subtraction before the hold is due, so the hold is registered for the consumer
  // of the last cycle and for one beyond it, against the ring size and CPL_CONSUMER of this
  // cycle. Any other consumer holds intake for a cycle.
  function automatic logic ring_full(input ring_idx_t taken, input logic [3:0] ring_log2);
    ring_idx_t free_mask;
    free_mask = ring_idx_t'((32'd1 << ring_log2) - 1);
    return |(taken & ~free_mask);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_consumer_q <= '0;
      advanced_consumer_q <= '0;
      seen_hold_q <= '0;
      advanced_hold_q <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        ring_idx_t taken;
        taken = queue_consumer[q] - cpl_consumer_next[q];
        seen_consumer_q[q] <= queue_consumer[q];
        advanced_consumer_q[q] <= queue_consumer[q] + 1'b1;
        seen_hold_q[q] <= ring_full(taken, ring_log2_next[q]);
        advanced_hold_q[q] <= ring_full(taken + 1'b1, ring_log2_next[q]);
      end
    end
  end

  always_comb begin
    queue_intake_hold = '0;
    for (int q = 0; q < NumQueues; q++) begin
      if (queue_consumer[q] == seen_consumer_q[q]) begin
        queue_intake_hold[q] = Train && seen_hold_q[q];
      end else if (queue_consumer[q] == advanced_consumer_q[q]) begin
        queue_intake_hold[q] = Train && advanced_hold_q[q];
      end else begin
        queue_intake_hold[q] = Train;
      end
    end
  end

`ifndef SYNTHESIS
  mrb_regs_queue_write_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> 32'(write_queue) < NumQueues && write_offset inside {
      QRingBaseLo,
      QRingBaseHi,
      QRingSize,
      QDoorbell,
      QConfig,
      QErrStatus,
      QCplBaseLo,
      QCplBaseHi,
      QCplConsumer
  });
  if (Train) begin : g_train_check
    for (genvar q = 0; q < NumQueues; q++) begin : g_queue
      mrb_regs_queue_intake_hold :
      assert property (@(posedge clk) disable iff (!rst_n) ring_full(
          queue_consumer[q] - cpl_consumer_q[q], ring_log2_q[q]
      ) |-> queue_intake_hold[q]);
    end
  end
`endif

endmodule

module mrb_qsched_props
  import mrb_pkg::*;
  import mrb_fetch_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic job_take_valid,
    input queue_t job_take_queue,
    input logic [NumPorts-1:0] aux_req_valid,
    input aux_req_t [NumPorts-1:0] aux_req,
    input logic [MaxQueues-1:0] queue_busy
);

  localparam int unsigned NumQueues = Cfg.num_queues;

  // a read is open from the first cycle of its request until its job is taken
  logic [MaxQueues-1:0] seen;
  logic [MaxQueues-1:0] seen_last_q;
  logic [MaxQueues-1:0] fresh;
  logic [MaxQueues-1:0][1:0] reads_q;

  always_comb begin
    seen = '0;
    for (int p = 0; p < NumPorts; p++) begin
      aux_tag_t tag;
      tag = aux_tag_t'(aux_req[p].tag);
      if (aux_req_valid[p] && tag.kind == TagDesc) seen[tag.payload[QueueWidth-1:0]] = 1'b1;
    end
    fresh = seen & ~seen_last_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_last_q <= '0;
      reads_q <= '0;
    end else begin
      seen_last_q <= seen;
      for (int q = 0; q < MaxQueues; q++) begin
        reads_q[q] <= reads_q[q] + 2'(fresh[q]) - 2'(job_take_valid && job_take_queue == queue_t'(q));
      end
    end
  end

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    mrb_qsched_read_busy :
    assert property (@(posedge clk) disable iff (!rst_n) seen[q] |-> queue_busy[q]);
    mrb_qsched_open_busy :
    assert property (@(posedge clk) disable iff (!rst_n) reads_q[q] != '0 |-> queue_busy[q]);
    mrb_qsched_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) fresh[q] |-> reads_q[q] == '0);
    mrb_qsched_take_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_take_valid && job_take_queue == queue_t'(q) |-> reads_q[q] != '0 && !seen[q]);
  end

endmodule

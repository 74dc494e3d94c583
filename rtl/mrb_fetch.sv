module mrb_fetch
  import mrb_pkg::*;
  import mrb_fetch_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter bit Train = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input queue_cfg_t [MaxQueues-1:0] queue_cfg,
    input ring_idx_t [MaxQueues-1:0] queue_consumer,
    input logic [MaxQueues-1:0] job_pending,
    output logic job_take_valid,
    output queue_t job_take_queue,
    output logic [MaxQueues-1:0] offer_valid,
    output bag_offer_t [MaxQueues-1:0] offer,
    input logic grant_valid,
    input dispatch_grant_t grant,
    output logic grant_ready,
    output table_t snap_table,
    input tbl_snapshot_t snap,
    input logic snap_usable,
    output logic snap_take,
    output logic bag_valid,
    output bag_ctx_t bag,
    output logic job_end_valid,
    output job_end_t job_end,
    input logic job_end_ready,
    input logic [MaxQueues-1:0] job_end_room,
    output logic [NumPorts-1:0] aux_req_valid,
    output aux_req_t [NumPorts-1:0] aux_req,
    input logic [NumPorts-1:0] aux_req_ready,
    input logic [NumPorts-1:0] aux_beat_valid,
    input aux_beat_t [NumPorts-1:0] aux_beat,
    output logic [NumPorts-1:0] issue_valid,
    output row_req_t [NumPorts-1:0] issue,
    input logic [NumPorts-1:0] issue_ready,
    output logic [NumPorts-1:0] retire_valid,
    output row_retire_t [NumPorts-1:0] retire,
    input logic [NumPorts-1:0] retire_ready,
    input logic [NumPorts-1:0] park_valid,
    input slot_t [NumPorts-1:0] park_slot,
    input logic [NumPorts-1:0] unpark_valid,
    input slot_t [NumPorts-1:0] unpark_slot,
    input logic [NumPorts-1:0] head_valid,
    input head_update_t [NumPorts-1:0] head,
    input logic [NumPorts-1:0] window_release_valid,
    input beat_count_t [NumPorts-1:0] window_release_beats
);

  localparam int unsigned OutEntries = 8;

  // job engine and offset former
  logic [NumPorts-1:0] desc_req_valid;
  aux_req_t [NumPorts-1:0] desc_req;
  logic [NumPorts-1:0] desc_req_take;
  logic [NumPorts-1:0] desc_beat_valid;
  logic [NumPorts-1:0] offset_req_valid;
  aux_req_t [NumPorts-1:0] offset_req;
  logic [NumPorts-1:0] offset_req_take;
  logic [NumPorts-1:0] offset_beat_valid;
  logic start_valid;
  queue_t start_queue;
  addr_t start_offsets_addr;
  addr_t start_indices_addr;
  addr_t start_weights_addr;
  logic start_off64;
  logic start_idx64;
  bag_count_t start_num_bags;
  logic start_grad;
  addr_t start_rows_addr;
  addr_t start_state_addr;
  logic [MaxQueues-1:0] stopped;
  logic take_valid;
  queue_t take_queue;
  logic [MaxQueues-1:0] offer_present;
  row_count_t [MaxQueues-1:0] offer_rows;
  bag_idx_t [MaxQueues-1:0] offer_bag;
  addr_t [MaxQueues-1:0] offer_index_addr;
  addr_t [MaxQueues-1:0] offer_weight_addr;
  row_t [MaxQueues-1:0] offer_row;
  logic [MaxQueues-1:0] offer_row_bad;
  addr_t [MaxQueues-1:0] offer_state_addr;
  logic [MaxQueues-1:0] bags_busy;
  logic former_error_valid;
  queue_t former_error_queue;
  bag_idx_t former_error_bag;
  err_code_e former_error_code;

  // pipes
  logic [NumPorts-1:0] init_valid;
  slot_init_t init;
  logic [NumPorts-1:0] stop_valid;
  stop_event_t [NumPorts-1:0] stop;
  logic [NumPorts-1:0] issued_valid;
  queue_t [NumPorts-1:0] issued_queue;
  logic [NumPorts-1:0] chunk_req_valid;
  aux_req_t [NumPorts-1:0] chunk_req;
  logic [NumPorts-1:0] chunk_req_take;
  logic [NumPorts-1:0] chunk_beat_valid;
  logic [NumPorts-1:0] pick_valid;
  pick_t [NumPorts-1:0] pick;
  logic [NumPorts-1:0][1:0] output_free;
  logic [NumPorts-1:0] window_return_valid;
  beat_count_t [NumPorts-1:0] window_return_beats;

  // gradient bag headers
  logic job_bag_valid;
  bag_ctx_t job_bag;
  logic [NumPorts-1:0] header_valid;
  bag_ctx_t [NumPorts-1:0] header;
  logic [NumPorts-1:0] header_take;
  logic header_turn_q;
  logic header_pipe;

  // aux port registers
  logic [NumPorts-1:0] port_load;
  logic [NumPorts-1:0] aux_req_valid_q;
  aux_req_t [NumPorts-1:0] aux_req_q;

  mrb_fetch_job #(
      .Cfg  (Cfg),
      .Train(Train)
  ) u_job (
      .clk               (clk),
      .rst_n             (rst_n),
      .queue_cfg         (queue_cfg),
      .queue_consumer    (queue_consumer),
      .job_pending       (job_pending),
      .job_take_valid    (job_take_valid),
      .job_take_queue    (job_take_queue),
      .offer_valid       (offer_valid),
      .offer             (offer),
      .grant_valid       (grant_valid),
      .grant             (grant),
      .grant_ready       (grant_ready),
      .snap_table        (snap_table),
      .snap              (snap),
      .snap_usable       (snap_usable),
      .snap_take         (snap_take),
      .bag_valid         (job_bag_valid),
      .bag               (job_bag),
      .job_end_valid     (job_end_valid),
      .job_end           (job_end),
      .job_end_ready     (job_end_ready),
      .job_end_room      (job_end_room),
      .req_valid         (desc_req_valid),
      .req               (desc_req),
      .req_take          (desc_req_take),
      .beat_valid        (desc_beat_valid),
      .beat              (aux_beat),
      .start_valid       (start_valid),
      .start_queue       (start_queue),
      .start_offsets_addr(start_offsets_addr),
      .start_indices_addr(start_indices_addr),
      .start_weights_addr(start_weights_addr),
      .start_off64       (start_off64),
      .start_idx64       (start_idx64),
      .start_num_bags    (start_num_bags),
      .start_grad        (start_grad),
      .start_rows_addr   (start_rows_addr),
      .start_state_addr  (start_state_addr),
      .stopped           (stopped),
      .take_valid        (take_valid),
      .take_queue        (take_queue),
      .offer_present     (offer_present),
      .offer_rows        (offer_rows),
      .offer_bag         (offer_bag),
      .offer_index_addr  (offer_index_addr),
      .offer_weight_addr (offer_weight_addr),
      .offer_row         (offer_row),
      .offer_row_bad     (offer_row_bad),
      .offer_state_addr  (offer_state_addr),
      .bags_busy         (bags_busy),
      .former_error_valid(former_error_valid),
      .former_error_queue(former_error_queue),
      .former_error_bag  (former_error_bag),
      .former_error_code (former_error_code),
      .init_valid        (init_valid),
      .init              (init),
      .stop_valid        (stop_valid),
      .stop              (stop),
      .issued_valid      (issued_valid),
      .issued_queue      (issued_queue),
      .header_busy       (|header_valid),
      .header_sent_valid (|header_take),
      .header_sent_queue (header[header_pipe].queue_id)
  );

  mrb_fetch_bags #(
      .Cfg(Cfg)
  ) u_bags (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_valid       (start_valid),
      .start_queue       (start_queue),
      .start_offsets_addr(start_offsets_addr),
      .start_indices_addr(start_indices_addr),
      .start_weights_addr(start_weights_addr),
      .start_off64       (start_off64),
      .start_idx64       (start_idx64),
      .start_num_bags    (start_num_bags),
      .start_grad        (start_grad),
      .start_rows_addr   (start_rows_addr),
      .start_state_addr  (start_state_addr),
      .stopped           (stopped),
      .take_valid        (take_valid),
      .take_queue        (take_queue),
      .req_valid         (offset_req_valid),
      .req               (offset_req),
      .req_take          (offset_req_take),
      .beat_valid        (offset_beat_valid),
      .beat              (aux_beat),
      .offer_present     (offer_present),
      .offer_rows        (offer_rows),
      .offer_bag         (offer_bag),
      .offer_index_addr  (offer_index_addr),
      .offer_weight_addr (offer_weight_addr),
      .offer_row         (offer_row),
      .offer_row_bad     (offer_row_bad),
      .offer_state_addr  (offer_state_addr),
      .busy              (bags_busy),
      .error_valid       (former_error_valid),
      .error_queue       (former_error_queue),
      .error_bag         (former_error_bag),
      .error_code        (former_error_code)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_pipe
    mrb_fetch_slots #(
        .Cfg       (Cfg),
        .OutEntries(OutEntries)
    ) u_slots (
        .clk                 (clk),
        .rst_n               (rst_n),
        .init_valid          (init_valid[p]),
        .init                (init),
        .poison_valid        (stop_valid),
        .poison              (stop),
        .park_valid          (park_valid[p]),
        .park_slot           (park_slot[p]),
        .unpark_valid        (unpark_valid[p]),
        .unpark_slot         (unpark_slot[p]),
        .head_valid          (head_valid[p]),
        .head                (head[p]),
        .window_release_valid(window_release_valid[p]),
        .window_release_beats(window_release_beats[p]),
        .window_return_valid (window_return_valid[p]),
        .window_return_beats (window_return_beats[p]),
        .req_valid           (chunk_req_valid[p]),
        .req                 (chunk_req[p]),
        .req_take            (chunk_req_take[p]),
        .beat_valid          (chunk_beat_valid[p]),
        .beat_payload        (aux_beat[p].tag[7:0]),
        .beat_error          (aux_beat[p].error),
        .pick_valid          (pick_valid[p]),
        .pick                (pick[p]),
        .output_free         (output_free[p]),
        .sent_valid          (header_take[p]),
        .sent_slot           (header[p].slot)
    );

    mrb_fetch_issue #(
        .Cfg       (Cfg),
        .OutEntries(OutEntries)
    ) u_issue (
        .clk                (clk),
        .rst_n              (rst_n),
        .init_valid         (init_valid[p]),
        .init               (init),
        .beat_valid         (chunk_beat_valid[p]),
        .beat_payload       (aux_beat[p].tag[7:0]),
        .beat_data          (aux_beat[p].data),
        .pick_valid         (pick_valid[p]),
        .pick               (pick[p]),
        .issue_valid        (issue_valid[p]),
        .issue              (issue[p]),
        .issue_ready        (issue_ready[p]),
        .retire_valid       (retire_valid[p]),
        .retire             (retire[p]),
        .retire_ready       (retire_ready[p]),
        .output_free        (output_free[p]),
        .window_return_valid(window_return_valid[p]),
        .window_return_beats(window_return_beats[p]),
        .stop_valid         (stop_valid[p]),
        .stop               (stop[p]),
        .issued_valid       (issued_valid[p]),
        .issued_queue       (issued_queue[p]),
        .header_valid       (header_valid[p]),
        .header             (header[p]),
        .header_take        (header_take[p])
    );

    // beat routing by tag
    always_comb begin
      tag_kind_e kind;
      kind = tag_kind_e'(aux_beat[p].tag[9:8]);
      desc_beat_valid[p] = aux_beat_valid[p] && kind == TagDesc;
      offset_beat_valid[p] = aux_beat_valid[p] && kind == TagOffset;
      chunk_beat_valid[p] = aux_beat_valid[p] && (kind == TagIndex || kind == TagWeight);
    end

    // request port, descriptors first, then offsets, then index chunks
    assign port_load[p] = !aux_req_valid_q[p] || aux_req_ready[p];
    assign desc_req_take[p] = port_load[p] && desc_req_valid[p];
    assign offset_req_take[p] = port_load[p] && !desc_req_valid[p] && offset_req_valid[p];
    assign chunk_req_take[p] = port_load[p] && !desc_req_valid[p] && !offset_req_valid[p] &&
        chunk_req_valid[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aux_req_valid_q[p] <= 1'b0;
        aux_req_q[p] <= '0;
      end else if (port_load[p]) begin
        aux_req_valid_q[p] <= desc_req_valid[p] || offset_req_valid[p] || chunk_req_valid[p];
        if (desc_req_valid[p]) aux_req_q[p] <= desc_req[p];
        else if (offset_req_valid[p]) aux_req_q[p] <= offset_req[p];
        else aux_req_q[p] <= chunk_req[p];
      end
    end

    assign aux_req_valid[p] = aux_req_valid_q[p];
    assign aux_req[p] = aux_req_q[p];
  end

  // One header a cycle, the pipes taking turns, and grants wait while one is waiting. A lookup
  // bag leaves a cycle after its grant, so a header that shows in that cycle waits for the next.
  assign header_pipe = header_valid[1] && (!header_valid[0] || header_turn_q);
  assign header_take = job_bag_valid ? '0 : header_valid & (NumPorts'(1) << header_pipe);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) header_turn_q <= 1'b0;
    else if (|header_take) header_turn_q <= !header_pipe;
  end

  assign bag_valid = job_bag_valid || |header_take;
  assign bag = job_bag_valid ? job_bag : header[header_pipe];

`ifndef SYNTHESIS
  for (genvar p = 0; p < NumPorts; p++) begin : g_assert
    mrb_fetch_aux_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        aux_req_valid[p] && !aux_req_ready[p] |=> aux_req_valid[p] && $stable(
        aux_req[p]
    ));
    mrb_fetch_aux_beats :
    assert property (@(posedge clk) disable iff (!rst_n)
        aux_req_valid[p] |-> aux_req[p].beats inside {3'd1, 3'd2});
    mrb_fetch_issue_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_valid[p] && !issue_ready[p] |=> issue_valid[p] && $stable(
        issue[p]
    ));
    mrb_fetch_retire_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        retire_valid[p] && !retire_ready[p] |=> retire_valid[p] && $stable(
        retire[p]
    ));
  end
  logic grant_fired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_fired_q <= 1'b0;
    else grant_fired_q <= grant_valid && grant_ready;
  end

  mrb_fetch_bag_on_grant :
  assert property (@(posedge clk) disable iff (!rst_n) job_bag_valid |-> grant_fired_q);
  mrb_fetch_one_bag :
  assert property (@(posedge clk) disable iff (!rst_n) !(job_bag_valid && |header_take));
  mrb_fetch_header_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) |header_take |-> bag.pipe == header_pipe);
  mrb_fetch_job_end_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_end_valid && !job_end_ready |=> job_end_valid && $stable(
      job_end
  ));
`endif

endmodule

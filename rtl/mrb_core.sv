module mrb_core
  import mrb_pkg::*;
#(
    parameter mrb_cfg_t Cfg = MrbDefaultCfg,
    parameter bit Train = 1'b0,
    parameter type apb_req_t = mrb_pkg::apb_req_t,
    parameter type apb_rsp_t = mrb_pkg::apb_rsp_t,
    parameter type axi_req_t = mrb_pkg::axi_req_t,
    parameter type axi_rsp_t = mrb_pkg::axi_rsp_t,
    parameter type stream_req_t = mrb_pkg::stream_req_t,
    parameter type stream_rsp_t = mrb_pkg::stream_rsp_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  apb_req_t                   apb_req,
    output apb_rsp_t                   apb_rsp,
    output logic                       irq_done,
    output logic                       irq_error,
    output logic                       irq_event,
    output axi_req_t    [NumPorts-1:0] mem_req,
    input  axi_rsp_t    [NumPorts-1:0] mem_rsp,
    output stream_req_t                stream_req,
    input  stream_rsp_t                stream_rsp
);

  localparam int unsigned ReleaseLanes = Train ? CountReleaseLanes : NumPorts;

  logic rst_sync_n;

  // registers to queues and tables
  queue_cfg_t [MaxQueues-1:0] queue_cfg;
  ring_idx_t [MaxQueues-1:0] queue_producer;
  ring_idx_t [MaxQueues-1:0] queue_consumer;
  logic [MaxQueues-1:0] queue_intake_hold;
  logic [MaxQueues-1:0] queue_busy;
  logic stage_valid;
  table_t stage_table;
  tbl_desc_t stage_desc;
  logic commit_valid;
  table_t commit_table;
  logic commit_ready;
  logic commit_ack;
  table_t commit_ack_table;
  version_t commit_version;
  table_t info_table;
  version_t info_version;
  version_t info_retired;
  tbl_desc_t info_desc;
  logic retire_event;
  logic lock_cmd_valid;
  lock_cmd_t lock_cmd;
  logic lock_cmd_ready;
  logic lock_cmd_full;
  logic lock_ack;
  logic release_ack;
  logic job_done_valid;
  job_done_t job_done;
  logic [NumCounters-1:0][1:0] count_inc;

  // queue scheduling and dispatch
  logic [MaxQueues-1:0] job_pending;
  logic job_take_valid;
  queue_t job_take_queue;
  logic [MaxQueues-1:0] offer_valid;
  bag_offer_t [MaxQueues-1:0] offer;
  logic grant_valid;
  dispatch_grant_t grant;
  logic grant_ready;
  slot_free_t [NumPorts-1:0] slot_free;
  logic [NumPorts-1:0] slot_free_valid;

  // snapshots and version counts
  table_t snap_table;
  tbl_snapshot_t snap;
  logic snap_usable;
  logic snap_take;
  logic [NumPorts-1:0] count_release_valid;
  count_idx_t [NumPorts-1:0] count_release_idx;

  // output writes and the gradient hand-off
  logic [NumPorts-1:0] vec_run_valid;
  write_run_t [NumPorts-1:0] vec_run;
  logic [NumPorts-1:0] vec_run_ready;
  logic [NumPorts-1:0] vec_beat_valid;
  write_beat_t [NumPorts-1:0] vec_beat;
  logic [NumPorts-1:0] vec_beat_ready;
  logic [NumPorts-1:0] vec_done_valid;
  write_done_t [NumPorts-1:0] vec_done;
  logic [NumPorts-1:0] rec_run_valid;
  write_run_t [NumPorts-1:0] rec_run;
  logic [NumPorts-1:0] rec_run_ready;
  logic [NumPorts-1:0] rec_beat_valid;
  write_beat_t [NumPorts-1:0] rec_beat;
  logic [NumPorts-1:0] rec_beat_ready;
  logic [NumPorts-1:0] rec_done_valid;
  write_done_t [NumPorts-1:0] rec_done;
  logic grad_valid;
  grad_vec_t grad;
  logic grad_ready;
  logic grad_beat_valid;
  acc_beat_t grad_beat;
  logic grad_beat_ready;
  logic grad_done_valid;
  grad_done_t grad_done;
  logic credit_valid;
  opt_credit_t credit;
  logic [ReleaseLanes-1:0] release_valid;
  count_idx_t [ReleaseLanes-1:0] release_idx;
  table_t [NumPorts-1:0] mark_table;
  version_t [NumPorts-1:0] mark_version;

  // dispatched bags and jobs
  logic bag_valid;
  bag_ctx_t bag;
  logic job_end_valid;
  job_end_t job_end;
  logic job_end_ready;
  logic [MaxQueues-1:0] job_end_room;

  // request path, one lane per pipe
  logic [NumPorts-1:0] issue_valid;
  row_req_t [NumPorts-1:0] issue;
  logic [NumPorts-1:0] issue_ready;
  logic [NumPorts-1:0] checked_valid;
  row_req_t [NumPorts-1:0] checked;
  logic [NumPorts-1:0] checked_ready;
  logic [NumPorts-1:0] lookup_valid;
  row_req_t [NumPorts-1:0] lookup;
  logic [NumPorts-1:0] lookup_replay;
  logic [NumPorts-1:0] lookup_ready;
  logic [NumPorts-1:0] retire_valid;
  row_retire_t [NumPorts-1:0] retire;
  logic [NumPorts-1:0] retire_ready;
  logic [NumPorts-1:0] park_valid;
  slot_t [NumPorts-1:0] park_slot;
  logic [NumPorts-1:0] unpark_valid;
  slot_t [NumPorts-1:0] unpark_slot;
  logic [NumPorts-1:0] delivered_valid;
  logic [NumPorts-1:0] delivered_epoch;
  logic [NumPorts-1:0] head_valid;
  head_update_t [NumPorts-1:0] head;
  logic [NumPorts-1:0] window_release_valid;
  beat_count_t [NumPorts-1:0] window_release_beats;

  // row locks against the cache
  logic inval_valid;
  row_inval_t inval;
  logic inval_ready;
  logic inval_done;

  // dedup against the cache
  logic [NumPorts-1:0] alloc_valid;
  dedup_alloc_t [NumPorts-1:0] alloc;
  logic [NumPorts-1:0] fill_done_valid;
  fill_done_t [NumPorts-1:0] fill_done;

  // memory side
  logic [NumPorts-1:0] miss_valid;
  mem_req_t [NumPorts-1:0] miss;
  logic [NumPorts-1:0] miss_ready;
  logic [NumPorts-1:0] aux_req_valid;
  aux_req_t [NumPorts-1:0] aux_req;
  logic [NumPorts-1:0] aux_req_ready;
  logic [NumPorts-1:0] aux_beat_valid;
  aux_beat_t [NumPorts-1:0] aux_beat;
  logic [NumPorts-1:0] fill_valid;
  fill_beat_t [NumPorts-1:0] fill;
  logic [NumPorts-1:0] port_beat_valid;
  pipe_beat_t [NumPorts-1:0] port_beat;
  logic [NumPorts-1:0] port_beat_ready;
  logic [NumPorts-1:0] hit_beat_valid;
  pipe_beat_t [NumPorts-1:0] hit_beat;
  logic [NumPorts-1:0] hit_beat_ready;
  logic [NumPorts-1:0] port_beat_event;
  logic [NumPorts-1:0] hit_event;
  logic [NumPorts-1:0] miss_event;
  logic [NumPorts-1:0] merge_event;
  logic [NumPorts-1:0] hold_event;

  // write clients and optimizer reads of each port
  logic [NumPorts-1:0][NumWriteClients-1:0] wr_run_valid;
  write_run_t [NumPorts-1:0][NumWriteClients-1:0] wr_run;
  logic [NumPorts-1:0][NumWriteClients-1:0] wr_run_ready;
  logic [NumPorts-1:0][NumWriteClients-1:0] wr_beat_valid;
  write_beat_t [NumPorts-1:0][NumWriteClients-1:0] wr_beat;
  logic [NumPorts-1:0][NumWriteClients-1:0] wr_beat_ready;
  logic [NumPorts-1:0][NumWriteClients-1:0] wr_done_valid;
  write_done_t [NumPorts-1:0][NumWriteClients-1:0] wr_done;
  logic [NumPorts-1:0] opt_read_valid;
  opt_read_t [NumPorts-1:0] opt_read;
  logic [NumPorts-1:0] opt_read_ready;
  logic [NumPorts-1:0] opt_beat_valid;
  opt_beat_t [NumPorts-1:0] opt_beat;

  // pipes
  logic [NumPorts-1:0] deq_in_valid;
  deq_in_t [NumPorts-1:0] deq_in;
  logic [NumPorts-1:0] deq_in_ready;
  logic [NumPorts-1:0] deq_out_valid;
  deq_out_t [NumPorts-1:0] deq_out;
  logic [NumPorts-1:0] deq_out_ready;
  logic [NumPorts-1:0] bag_done_valid;
  bag_done_t [NumPorts-1:0] bag_done;
  logic [NumPorts-1:0] drain_valid;
  slot_t [NumPorts-1:0] drain_slot;
  logic [NumPorts-1:0] drain_ready;
  logic [NumPorts-1:0] acc_valid;
  acc_beat_t [NumPorts-1:0] acc;
  logic [NumPorts-1:0] acc_ready;
  logic stream_beat_event;

  mrb_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  mrb_regs #(
      .Cfg      (Cfg),
      .Train    (Train),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .apb_req         (apb_req),
      .apb_rsp         (apb_rsp),
      .irq_done        (irq_done),
      .irq_error       (irq_error),
      .irq_event       (irq_event),
      .queue_cfg       (queue_cfg),
      .queue_producer  (queue_producer),
      .queue_consumer  (queue_consumer),
      .queue_intake_hold(queue_intake_hold),
      .queue_busy      (queue_busy),
      .stage_valid     (stage_valid),
      .stage_table     (stage_table),
      .stage_desc      (stage_desc),
      .commit_valid    (commit_valid),
      .commit_table    (commit_table),
      .commit_ready    (commit_ready),
      .commit_ack      (commit_ack),
      .commit_ack_table(commit_ack_table),
      .commit_version  (commit_version),
      .info_table      (info_table),
      .info_version    (info_version),
      .info_retired    (info_retired),
      .info_desc       (info_desc),
      .retire_event    (retire_event),
      .lock_cmd_valid  (lock_cmd_valid),
      .lock_cmd        (lock_cmd),
      .lock_cmd_ready  (lock_cmd_ready),
      .lock_cmd_full   (lock_cmd_full),
      .lock_ack        (lock_ack),
      .release_ack     (release_ack),
      .job_done_valid  (job_done_valid),
      .job_done        (job_done),
      .count_inc       (count_inc)
  );

  mrb_qsched #(
      .Cfg(Cfg)
  ) u_qsched (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .queue_cfg      (queue_cfg),
      .queue_producer (queue_producer),
      .queue_consumer (queue_consumer),
      .queue_intake_hold(queue_intake_hold),
      .job_pending    (job_pending),
      .job_take_valid (job_take_valid),
      .job_take_queue (job_take_queue),
      .offer_valid    (offer_valid),
      .offer          (offer),
      .grant_valid    (grant_valid),
      .grant          (grant),
      .grant_ready    (grant_ready),
      .slot_free_valid(slot_free_valid),
      .slot_free      (slot_free),
      .aux_req_valid  (aux_req_valid),
      .aux_req        (aux_req),
      .queue_busy     (queue_busy)
  );

  mrb_fetch #(
      .Cfg  (Cfg),
      .Train(Train)
  ) u_fetch (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .queue_cfg           (queue_cfg),
      .queue_consumer      (queue_consumer),
      .job_pending         (job_pending),
      .job_take_valid      (job_take_valid),
      .job_take_queue      (job_take_queue),
      .offer_valid         (offer_valid),
      .offer               (offer),
      .grant_valid         (grant_valid),
      .grant               (grant),
      .grant_ready         (grant_ready),
      .snap_table          (snap_table),
      .snap                (snap),
      .snap_usable         (snap_usable),
      .snap_take           (snap_take),
      .bag_valid           (bag_valid),
      .bag                 (bag),
      .job_end_valid       (job_end_valid),
      .job_end             (job_end),
      .job_end_ready       (job_end_ready),
      .job_end_room        (job_end_room),
      .aux_req_valid       (aux_req_valid),
      .aux_req             (aux_req),
      .aux_req_ready       (aux_req_ready),
      .aux_beat_valid      (aux_beat_valid),
      .aux_beat            (aux_beat),
      .issue_valid         (issue_valid),
      .issue               (issue),
      .issue_ready         (issue_ready),
      .retire_valid        (retire_valid),
      .retire              (retire),
      .retire_ready        (retire_ready),
      .park_valid          (park_valid),
      .park_slot           (park_slot),
      .unpark_valid        (unpark_valid),
      .unpark_slot         (unpark_slot),
      .head_valid          (head_valid),
      .head                (head),
      .window_release_valid(window_release_valid),
      .window_release_beats(window_release_beats)
  );

  mrb_tblver #(
      .Cfg         (Cfg),
      .ReleaseLanes(ReleaseLanes)
  ) u_tblver (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .stage_valid        (stage_valid),
      .stage_table        (stage_table),
      .stage_desc         (stage_desc),
      .commit_valid       (commit_valid),
      .commit_table       (commit_table),
      .commit_ready       (commit_ready),
      .commit_ack         (commit_ack),
      .commit_ack_table   (commit_ack_table),
      .commit_version     (commit_version),
      .info_table         (info_table),
      .info_version       (info_version),
      .info_retired       (info_retired),
      .info_desc          (info_desc),
      .retire_event       (retire_event),
      .snap_table         (snap_table),
      .snap               (snap),
      .snap_usable        (snap_usable),
      .snap_take          (snap_take),
      .count_release_valid(release_valid),
      .count_release_idx  (release_idx),
      .mark_table         (mark_table),
      .mark_version       (mark_version)
  );

  logic opt_lock_valid;
  opt_lock_cmd_t opt_lock;
  logic opt_lock_ready;
  logic opt_ack_valid;
  opt_lock_ack_t opt_ack;

  mrb_rowlock #(
      .Cfg(Cfg)
  ) u_rowlock (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .lock_cmd_valid (lock_cmd_valid),
      .lock_cmd       (lock_cmd),
      .lock_cmd_ready (lock_cmd_ready),
      .lock_cmd_full  (lock_cmd_full),
      .lock_ack       (lock_ack),
      .release_ack    (release_ack),
      .opt_lock_valid (opt_lock_valid),
      .opt_lock       (opt_lock),
      .opt_lock_ready (opt_lock_ready),
      .opt_ack_valid  (opt_ack_valid),
      .opt_ack        (opt_ack),
      .req_valid      (issue_valid),
      .req            (issue),
      .req_ready      (issue_ready),
      .checked_valid  (checked_valid),
      .checked        (checked),
      .checked_ready  (checked_ready),
      .park_valid     (park_valid),
      .park_slot      (park_slot),
      .unpark_valid   (unpark_valid),
      .unpark_slot    (unpark_slot),
      .delivered_valid(delivered_valid),
      .delivered_epoch(delivered_epoch),
      .inval_valid    (inval_valid),
      .inval          (inval),
      .inval_ready    (inval_ready),
      .inval_done     (inval_done),
      .hold_event     (hold_event)
  );

  mrb_dedup #(
      .Cfg(Cfg)
  ) u_dedup (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .req_valid      (checked_valid),
      .req            (checked),
      .req_ready      (checked_ready),
      .lookup_valid   (lookup_valid),
      .lookup         (lookup),
      .lookup_replay  (lookup_replay),
      .lookup_ready   (lookup_ready),
      .alloc_valid    (alloc_valid),
      .alloc          (alloc),
      .fill_done_valid(fill_done_valid),
      .fill_done      (fill_done),
      .merge_event    (merge_event)
  );

  mrb_cache #(
      .Cfg(Cfg)
  ) u_cache (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .lookup_valid   (lookup_valid),
      .lookup         (lookup),
      .lookup_replay  (lookup_replay),
      .lookup_ready   (lookup_ready),
      .alloc_valid    (alloc_valid),
      .alloc          (alloc),
      .fill_done_valid(fill_done_valid),
      .fill_done      (fill_done),
      .miss_valid     (miss_valid),
      .miss           (miss),
      .miss_ready     (miss_ready),
      .fill_valid     (fill_valid),
      .fill           (fill),
      .hit_valid      (hit_beat_valid),
      .hit            (hit_beat),
      .hit_ready      (hit_beat_ready),
      .inval_valid    (inval_valid),
      .inval          (inval),
      .inval_ready    (inval_ready),
      .inval_done     (inval_done),
      .mark_table     (mark_table),
      .mark_version   (mark_version),
      .hit_event      (hit_event),
      .miss_event     (miss_event)
  );

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    mrb_axim #(
        .Cfg      (Cfg),
        .Write    (Train),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t)
    ) u_axim (
        .clk           (clk),
        .rst_n         (rst_sync_n),
        .axi_req       (mem_req[port]),
        .axi_rsp       (mem_rsp[port]),
        .miss_valid    (miss_valid[port]),
        .miss          (miss[port]),
        .miss_ready    (miss_ready[port]),
        .aux_req_valid (aux_req_valid[port]),
        .aux_req       (aux_req[port]),
        .aux_req_ready (aux_req_ready[port]),
        .beat_valid    (port_beat_valid[port]),
        .beat          (port_beat[port]),
        .beat_ready    (port_beat_ready[port]),
        .fill_valid    (fill_valid[port]),
        .fill          (fill[port]),
        .aux_beat_valid(aux_beat_valid[port]),
        .aux_beat      (aux_beat[port]),
        .opt_read_valid(opt_read_valid[port]),
        .opt_read      (opt_read[port]),
        .opt_read_ready(opt_read_ready[port]),
        .opt_beat_valid(opt_beat_valid[port]),
        .opt_beat      (opt_beat[port]),
        .wr_run_valid  (wr_run_valid[port]),
        .wr_run        (wr_run[port]),
        .wr_run_ready  (wr_run_ready[port]),
        .wr_beat_valid (wr_beat_valid[port]),
        .wr_beat       (wr_beat[port]),
        .wr_beat_ready (wr_beat_ready[port]),
        .wr_done_valid (wr_done_valid[port]),
        .wr_done       (wr_done[port]),
        .beat_event    (port_beat_event[port])
    );

    mrb_pool #(
        .Cfg(Cfg)
    ) u_pool (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .bag_valid           (bag_valid && bag.pipe == 1'(port)),
        .bag                 (bag),
        .retire_valid        (retire_valid[port]),
        .retire              (retire[port]),
        .retire_ready        (retire_ready[port]),
        .port_valid          (port_beat_valid[port]),
        .port_beat           (port_beat[port]),
        .port_ready          (port_beat_ready[port]),
        .hit_valid           (hit_beat_valid[port]),
        .hit_beat            (hit_beat[port]),
        .hit_ready           (hit_beat_ready[port]),
        .deq_in_valid        (deq_in_valid[port]),
        .deq_in              (deq_in[port]),
        .deq_in_ready        (deq_in_ready[port]),
        .deq_out_valid       (deq_out_valid[port]),
        .deq_out             (deq_out[port]),
        .deq_out_ready       (deq_out_ready[port]),
        .delivered_valid     (delivered_valid[port]),
        .delivered_epoch     (delivered_epoch[port]),
        .head_valid          (head_valid[port]),
        .head                (head[port]),
        .window_release_valid(window_release_valid[port]),
        .window_release_beats(window_release_beats[port]),
        .done_valid          (bag_done_valid[port]),
        .done                (bag_done[port]),
        .drain_valid         (drain_valid[port]),
        .drain_slot          (drain_slot[port]),
        .drain_ready         (drain_ready[port]),
        .acc_valid           (acc_valid[port]),
        .acc                 (acc[port]),
        .acc_ready           (acc_ready[port])
    );

    mrb_dequant #(
        .Cfg(Cfg)
    ) u_dequant (
        .clk      (clk),
        .rst_n    (rst_sync_n),
        .in_valid (deq_in_valid[port]),
        .in       (deq_in[port]),
        .in_ready (deq_in_ready[port]),
        .out_valid(deq_out_valid[port]),
        .out      (deq_out[port]),
        .out_ready(deq_out_ready[port])
    );
  end

  mrb_out #(
      .Cfg         (Cfg),
      .Train       (Train),
      .stream_req_t(stream_req_t),
      .stream_rsp_t(stream_rsp_t)
  ) u_out (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .bag_valid          (bag_valid),
      .bag                (bag),
      .job_end_valid      (job_end_valid),
      .job_end            (job_end),
      .job_end_ready      (job_end_ready),
      .job_end_room       (job_end_room),
      .done_valid         (bag_done_valid),
      .done               (bag_done),
      .drain_valid        (drain_valid),
      .drain_slot         (drain_slot),
      .drain_ready        (drain_ready),
      .acc_valid          (acc_valid),
      .acc                (acc),
      .acc_ready          (acc_ready),
      .stream_req         (stream_req),
      .stream_rsp         (stream_rsp),
      .slot_free_valid    (slot_free_valid),
      .slot_free          (slot_free),
      .count_release_valid(count_release_valid),
      .count_release_idx  (count_release_idx),
      .job_done_valid     (job_done_valid),
      .job_done           (job_done),
      .stream_beat_event  (stream_beat_event),
      .queue_cfg          (queue_cfg),
      .vec_run_valid      (vec_run_valid),
      .vec_run            (vec_run),
      .vec_run_ready      (vec_run_ready),
      .vec_beat_valid     (vec_beat_valid),
      .vec_beat           (vec_beat),
      .vec_beat_ready     (vec_beat_ready),
      .vec_done_valid     (vec_done_valid),
      .vec_done           (vec_done),
      .rec_run_valid      (rec_run_valid),
      .rec_run            (rec_run),
      .rec_run_ready      (rec_run_ready),
      .rec_beat_valid     (rec_beat_valid),
      .rec_beat           (rec_beat),
      .rec_beat_ready     (rec_beat_ready),
      .rec_done_valid     (rec_done_valid),
      .rec_done           (rec_done),
      .grad_valid         (grad_valid),
      .grad               (grad),
      .grad_ready         (grad_ready),
      .grad_beat_valid    (grad_beat_valid),
      .grad_beat          (grad_beat),
      .grad_beat_ready    (grad_beat_ready),
      .grad_done_valid    (grad_done_valid),
      .grad_done          (grad_done),
      .credit_valid       (credit_valid),
      .credit             (credit)
  );

  // version count releases, the optimizer on the last lane
  assign release_valid[NumPorts-1:0] = count_release_valid;
  assign release_idx[NumPorts-1:0] = count_release_idx;

  // vector and record write clients
  for (genvar port = 0; port < NumPorts; port++) begin : g_out_write
    assign wr_run_valid[port][WriteVector] = vec_run_valid[port];
    assign wr_run[port][WriteVector] = vec_run[port];
    assign wr_beat_valid[port][WriteVector] = vec_beat_valid[port];
    assign wr_beat[port][WriteVector] = vec_beat[port];
    assign vec_run_ready[port] = wr_run_ready[port][WriteVector];
    assign vec_beat_ready[port] = wr_beat_ready[port][WriteVector];
    assign vec_done_valid[port] = wr_done_valid[port][WriteVector];
    assign vec_done[port] = wr_done[port][WriteVector];
    assign wr_run_valid[port][WriteRecord] = rec_run_valid[port];
    assign wr_run[port][WriteRecord] = rec_run[port];
    assign wr_beat_valid[port][WriteRecord] = rec_beat_valid[port];
    assign wr_beat[port][WriteRecord] = rec_beat[port];
    assign rec_run_ready[port] = wr_run_ready[port][WriteRecord];
    assign rec_beat_ready[port] = wr_beat_ready[port][WriteRecord];
    assign rec_done_valid[port] = wr_done_valid[port][WriteRecord];
    assign rec_done[port] = wr_done[port][WriteRecord];
  end

  // optimizer of the training variant
  if (Train) begin : g_optim
    logic [NumPorts-1:0] row_run_valid;
    write_run_t [NumPorts-1:0] row_run;
    logic [NumPorts-1:0] row_beat_valid;
    write_beat_t [NumPorts-1:0] row_beat;
    logic [NumPorts-1:0] state_run_valid;
    write_run_t [NumPorts-1:0] state_run;
    logic [NumPorts-1:0] state_beat_valid;
    write_beat_t [NumPorts-1:0] state_beat;
    logic [NumPorts-1:0] row_run_ready;
    logic [NumPorts-1:0] row_beat_ready;
    logic [NumPorts-1:0] row_done_valid;
    write_done_t [NumPorts-1:0] row_done;
    logic [NumPorts-1:0] state_run_ready;
    logic [NumPorts-1:0] state_beat_ready;
    logic [NumPorts-1:0] state_done_valid;
    write_done_t [NumPorts-1:0] state_done;

    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      assign wr_run_valid[port][WriteOptRow] = row_run_valid[port];
      assign wr_run[port][WriteOptRow] = row_run[port];
      assign wr_beat_valid[port][WriteOptRow] = row_beat_valid[port];
      assign wr_beat[port][WriteOptRow] = row_beat[port];
      assign row_run_ready[port] = wr_run_ready[port][WriteOptRow];
      assign row_beat_ready[port] = wr_beat_ready[port][WriteOptRow];
      assign row_done_valid[port] = wr_done_valid[port][WriteOptRow];
      assign row_done[port] = wr_done[port][WriteOptRow];
      assign wr_run_valid[port][WriteOptState] = state_run_valid[port];
      assign wr_run[port][WriteOptState] = state_run[port];
      assign wr_beat_valid[port][WriteOptState] = state_beat_valid[port];
      assign wr_beat[port][WriteOptState] = state_beat[port];
      assign state_run_ready[port] = wr_run_ready[port][WriteOptState];
      assign state_beat_ready[port] = wr_beat_ready[port][WriteOptState];
      assign state_done_valid[port] = wr_done_valid[port][WriteOptState];
      assign state_done[port] = wr_done[port][WriteOptState];
    end

    mrb_optim #(
        .Cfg(Cfg)
    ) u_optim (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .bag_valid          (bag_valid),
        .bag                (bag),
        .grad_valid         (grad_valid),
        .grad               (grad),
        .grad_ready         (grad_ready),
        .grad_beat_valid    (grad_beat_valid),
        .grad_beat          (grad_beat),
        .grad_beat_ready    (grad_beat_ready),
        .lock_valid         (opt_lock_valid),
        .lock               (opt_lock),
        .lock_ready         (opt_lock_ready),
        .lock_ack_valid     (opt_ack_valid),
        .lock_ack           (opt_ack),
        .read_valid         (opt_read_valid),
        .read               (opt_read),
        .read_ready         (opt_read_ready),
        .beat_valid         (opt_beat_valid),
        .beat               (opt_beat),
        .row_run_valid      (row_run_valid),
        .row_run            (row_run),
        .row_run_ready      (row_run_ready),
        .row_beat_valid     (row_beat_valid),
        .row_beat           (row_beat),
        .row_beat_ready     (row_beat_ready),
        .row_done_valid     (row_done_valid),
        .row_done           (row_done),
        .state_run_valid    (state_run_valid),
        .state_run          (state_run),
        .state_run_ready    (state_run_ready),
        .state_beat_valid   (state_beat_valid),
        .state_beat         (state_beat),
        .state_beat_ready   (state_beat_ready),
        .state_done_valid   (state_done_valid),
        .state_done         (state_done),
        .grad_done_valid    (grad_done_valid),
        .grad_done          (grad_done),
        .count_release_valid(release_valid[NumPorts]),
        .count_release_idx  (release_idx[NumPorts]),
        .credit_valid       (credit_valid),
        .credit             (credit)
    );
  end else begin : g_no_optim
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_optim;
    assign unused_optim = ^{opt_read_ready, opt_beat_valid, opt_beat, wr_run_ready, wr_beat_ready,
        wr_done_valid, wr_done, grad_valid, grad, grad_beat_valid, grad_beat, opt_lock_ready,
        opt_ack_valid, opt_ack};
    /* verilator lint_on UNUSEDSIGNAL */

    assign opt_lock_valid = 1'b0;
    assign opt_lock = '0;

    assign opt_read_valid = '0;
    assign opt_read = '0;
    assign grad_ready = 1'b0;
    assign grad_beat_ready = 1'b0;
    assign grad_done_valid = 1'b0;
    assign grad_done = '0;
    assign credit_valid = 1'b0;
    assign credit = '0;
    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      assign wr_run_valid[port][WriteOptRow] = 1'b0;
      assign wr_run[port][WriteOptRow] = '0;
      assign wr_beat_valid[port][WriteOptRow] = 1'b0;
      assign wr_beat[port][WriteOptRow] = '0;
      assign wr_run_valid[port][WriteOptState] = 1'b0;
      assign wr_run[port][WriteOptState] = '0;
      assign wr_beat_valid[port][WriteOptState] = 1'b0;
      assign wr_beat[port][WriteOptState] = '0;
    end
  end

  // counter events
  always_comb begin
    count_inc = '0;
    count_inc[CntBags] = {1'b0, bag_valid};
    count_inc[CntRows] = 2'(issue_valid[0] && issue_ready[0]) + 2'(issue_valid[1] && issue_ready[1]);
    count_inc[CntJobs] = {1'b0, job_done_valid};
    count_inc[CntPort0Beats] = {1'b0, port_beat_event[0]};
    count_inc[CntPort1Beats] = {1'b0, port_beat_event[1]};
    count_inc[CntCacheHits] = 2'(hit_event[0]) + 2'(hit_event[1]);
    count_inc[CntCacheMisses] = 2'(miss_event[0]) + 2'(miss_event[1]);
    count_inc[CntDedupMerges] = 2'(merge_event[0]) + 2'(merge_event[1]);
    count_inc[CntLockHolds] = 2'(hold_event[0]) + 2'(hold_event[1]);
    count_inc[CntCommits] = {1'b0, commit_ack};
    count_inc[CntStreamBeats] = {1'b0, stream_beat_event};
    count_inc[CntCycles] = 2'd1;
  end

`ifndef SYNTHESIS
  mrb_core_bag_one_pipe :
  assert property (@(posedge clk) disable iff (!rst_sync_n) bag_valid |-> !$isunknown(bag.pipe));
  mrb_core_grant_known :
  assert property (@(posedge clk) disable iff (!rst_sync_n) grant_valid |-> !$isunknown(grant));
`endif

endmodule

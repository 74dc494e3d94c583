bind mrb_qsched mrb_qsched_props #(
    .Cfg(Cfg)
) u_qsched_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_take_valid(job_take_valid),
    .job_take_queue(job_take_queue),
    .aux_req_valid (aux_req_valid),
    .aux_req       (aux_req),
    .queue_busy    (queue_busy)
);

bind mrb_tblver mrb_tblver_props #(
    .Cfg         (Cfg),
    .ReleaseLanes(ReleaseLanes)
) u_tblver_props (
    .clk                (clk),
    .rst_n              (rst_n),
    .commit_ack         (commit_ack),
    .commit_ack_table   (commit_ack_table),
    .commit_version     (commit_version),
    .info_table         (info_table),
    .info_retired       (info_retired),
    .snap_table         (snap_table),
    .snap               (snap),
    .snap_take          (snap_take),
    .count_release_valid(count_release_valid),
    .count_release_idx  (count_release_idx)
);

bind mrb_dedup mrb_dedup_props #(
    .Cfg(Cfg)
) u_dedup_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_valid      (req_valid),
    .req            (req),
    .req_ready      (req_ready),
    .lookup_valid   (lookup_valid),
    .lookup         (lookup),
    .lookup_replay  (lookup_replay),
    .lookup_ready   (lookup_ready),
    .alloc_valid    (alloc_valid),
    .alloc          (alloc),
    .fill_done_valid(fill_done_valid),
    .fill_done      (fill_done),
    .token_pick     ('1)
);

bind mrb_rowlock mrb_rowlock_props #(
    .Cfg      (Cfg),
    .HostSlots(HostLocks)
) u_rowlock_props (
    .clk            (clk),
    .rst_n          (rst_n),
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
    .req_valid      (req_valid),
    .req            (req),
    .req_ready      (req_ready),
    .checked_valid  (checked_valid),
    .checked        (checked),
    .checked_ready  (checked_ready),
    .delivered_valid(delivered_valid),
    .delivered_epoch(delivered_epoch),
    .inval_valid    (inval_valid),
    .inval_ready    (inval_ready),
    .inval_done     (inval_done),
    .token_pick     ('1),
    .lock_blocking  (entry_valid_q & entry_blocking_q),
    .lock_key       (entry_key_q),
    .lock_done_valid(done_valid),
    .lock_done_idx  (done_idx)
);

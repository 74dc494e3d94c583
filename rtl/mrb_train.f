rtl/mrb_pkg.sv
rtl/mrb_fp_pkg.sv
rtl/mrb_axim_pkg.sv
rtl/mrb_fetch_pkg.sv
rtl/mrb_cache_pkg.sv
rtl/mrb_rowlock_pkg.sv
rtl/mrb_optim_pkg.sv
rtl/mrb_rst_sync.sv
rtl/mrb_fifo.sv
rtl/mrb_ram_sp.sv
rtl/mrb_ram_1r1w.sv
rtl/mrb_prio_enc.sv
rtl/mrb_rr_arb.sv
rtl/mrb_fp_add.sv
rtl/mrb_fp_mul.sv
rtl/mrb_fp_div.sv
rtl/mrb_fp_recip.sv
rtl/mrb_fp_sqrt.sv
rtl/mrb_regs_queue.sv
rtl/mrb_regs.sv
rtl/mrb_qsched.sv
rtl/mrb_fetch_bags.sv
rtl/mrb_fetch_desc.sv
rtl/mrb_fetch_job.sv
rtl/mrb_fetch_index_pool.sv
rtl/mrb_fetch_slots.sv
rtl/mrb_fetch_issue.sv
rtl/mrb_fetch.sv
rtl/mrb_tblver_select.sv
rtl/mrb_tblver_entries.sv
rtl/mrb_tblver.sv
rtl/mrb_rowlock_hold.sv
rtl/mrb_rowlock_order.sv
rtl/mrb_rowlock_check.sv
rtl/mrb_rowlock_release.sv
rtl/mrb_rowlock.sv
rtl/mrb_dedup.sv
rtl/mrb_cache_tags.sv
rtl/mrb_cache_mshr.sv
rtl/mrb_cache_data.sv
rtl/mrb_cache_reader.sv
rtl/mrb_cache_pipe.sv
rtl/mrb_cache_inval.sv
rtl/mrb_cache.sv
rtl/mrb_axim_issue.sv
rtl/mrb_axim_resp.sv
rtl/mrb_axim_write.sv
rtl/mrb_axim.sv
rtl/mrb_dequant_lane.sv
rtl/mrb_dequant.sv
rtl/mrb_pool_in_fifo.sv
rtl/mrb_pool_fold.sv
rtl/mrb_pool_acc.sv
rtl/mrb_pool_window.sv
rtl/mrb_pool_decode.sv
rtl/mrb_pool_head.sv
rtl/mrb_pool_rows.sv
rtl/mrb_pool.sv
rtl/mrb_out_pack.sv
rtl/mrb_out_record.sv
rtl/mrb_out_credit.sv
rtl/mrb_out.sv
rtl/mrb_optim_scale.sv
rtl/mrb_optim_elem.sv
rtl/mrb_optim_engine.sv
rtl/mrb_optim_port.sv
rtl/mrb_optim_lock.sv
rtl/mrb_optim_free.sv
rtl/mrb_optim_report.sv
rtl/mrb_optim_intake.sv
rtl/mrb_optim.sv
rtl/mrb_core.sv
rtl/mrb_train.sv

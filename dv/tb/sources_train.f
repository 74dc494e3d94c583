-Idv/tb
dv/tb/mrb_tb_pkg.sv
dv/tb/mrb_axi_mem.sv
dv/tb/mrb_stream_sink.sv
dv/tb/mrb_ref_model.sv
dv/tb/mrb_host.sv
formal/mrb_qsched_props.sv
formal/mrb_tblver_props.sv
formal/mrb_dedup_props.sv
formal/mrb_rowlock_props.sv
dv/tb/mrb_optim_credit_check.sv
dv/tb/mrb_binds.sv
dv/tb/tb_mrb_train.sv
+define+MRB_TB_TOP=tb_mrb_train
dv/tb/mrb_window_monitor.sv
dv/tb/mrb_tb_exit.cpp
dv/tb/mrb_tb_coverage.cpp
+define+MRB_RAM_MACROS
-f
dv/models/models.f

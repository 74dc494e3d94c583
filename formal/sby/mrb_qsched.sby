[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang mrb_pkg.sv mrb_prio_enc.sv mrb_fetch_pkg.sv mrb_qsched.sv mrb_qsched_formal.sv --top mrb_qsched_formal
prep -top mrb_qsched_formal

[files]
rtl/mrb_pkg.sv
rtl/mrb_prio_enc.sv
rtl/mrb_fetch_pkg.sv
rtl/mrb_qsched.sv
formal/mrb_qsched_formal.sv

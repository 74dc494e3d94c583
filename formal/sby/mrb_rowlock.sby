[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang mrb_pkg.sv mrb_prio_enc.sv mrb_fifo.sv mrb_ram_1r1w.sv mrb_rr_arb.sv mrb_rowlock_pkg.sv mrb_rowlock_hold.sv mrb_rowlock_check.sv mrb_rowlock_order.sv mrb_rowlock_release.sv mrb_rowlock.sv mrb_rowlock_props.sv mrb_rowlock_formal.sv --top mrb_rowlock_formal
prep -top mrb_rowlock_formal

[files]
rtl/mrb_pkg.sv
rtl/mrb_prio_enc.sv
rtl/mrb_fifo.sv
rtl/mrb_ram_1r1w.sv
rtl/mrb_rr_arb.sv
rtl/mrb_rowlock_pkg.sv
rtl/mrb_rowlock_hold.sv
rtl/mrb_rowlock_check.sv
rtl/mrb_rowlock_order.sv
rtl/mrb_rowlock_release.sv
rtl/mrb_rowlock.sv
formal/mrb_rowlock_props.sv
formal/mrb_rowlock_formal.sv

# Bounded from reset at depth 17 on 4 lock entries (host share 2, optimizer tickets 2), 2 slots and
# 4 held reads per pipe, rows 0 and 1 of table 0. The first release acknowledge, of an optimizer
# lock, comes at step 16, so no re-entry after a release is reached.
[options]
mode bmc
depth 17

[engines]
abc bmc3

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

# Bounded from reset at depth 17 on 4 lock entries (host share 2, optimizer tickets 2), 2 slots and
# 4 held reads per pipe, rows 0 and 1 of table 0. The first release acknowledge, of an optimizer
# lock, comes at step 16, so no re-entry after a release is reached.
[options]
mode bmc
depth 17

[engines]
abc bmc3

[script]
read_slang -D FORMAL mrb_rowlock_props.sv mrb_rowlock_formal.sv -y rtl --top mrb_rowlock_formal
prep -top mrb_rowlock_formal

[files]
rtl
formal/mrb_rowlock_props.sv
formal/mrb_rowlock_formal.sv

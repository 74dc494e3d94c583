# Bounded at depth 40 on 2 lock entries (host share 1, one optimizer ticket) and row 0 only. The
# harness drives a host lock of row 0, a read of the row held by it and the lock's release, whose
# acknowledge comes at step 26, and every input is free from step 27. The held read passes the
# check again at step 30 and leaves at step 31, and a second lock of the row is granted at step 35.
[options]
mode bmc
depth 40

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D ROWLOCK_RELEASE_RUN mrb_rowlock_props.sv mrb_rowlock_formal.sv -y rtl --top mrb_rowlock_formal
prep -top mrb_rowlock_formal

[files]
rtl
formal/mrb_rowlock_props.sv
formal/mrb_rowlock_formal.sv

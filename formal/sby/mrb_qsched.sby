[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL mrb_qsched_props.sv mrb_qsched_formal.sv -y rtl --top mrb_qsched_formal
prep -top mrb_qsched_formal

[files]
rtl
formal/mrb_qsched_props.sv
formal/mrb_qsched_formal.sv

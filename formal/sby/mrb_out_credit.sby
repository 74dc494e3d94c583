[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL mrb_out_credit_formal.sv -y rtl --top mrb_out_credit_formal
prep -top mrb_out_credit_formal

[files]
rtl
formal/mrb_out_credit_formal.sv

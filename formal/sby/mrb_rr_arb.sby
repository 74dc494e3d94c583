[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL mrb_rr_arb_formal.sv -y rtl --top mrb_rr_arb_formal
prep -top mrb_rr_arb_formal

[files]
rtl
formal/mrb_rr_arb_formal.sv

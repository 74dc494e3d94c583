[options]
mode prove

[engines]
abc pdr

[script]
read_slang mrb_prio_enc.sv mrb_rr_arb.sv mrb_rr_arb_formal.sv --top mrb_rr_arb_formal
prep -top mrb_rr_arb_formal

[files]
rtl/mrb_prio_enc.sv
rtl/mrb_rr_arb.sv
formal/mrb_rr_arb_formal.sv

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL mrb_ram_1r1w_model.sv mrb_tblver_formal.sv -y rtl --top mrb_tblver_formal
prep -top mrb_tblver_formal

[files]
rtl
formal/mrb_ram_1r1w_model.sv
formal/mrb_tblver_formal.sv

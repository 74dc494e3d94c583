[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D TBLVER_BOUNDED mrb_ram_1r1w_model.sv mrb_tblver_formal.sv -y rtl --top mrb_tblver_formal
prep -top mrb_tblver_formal

[files]
rtl
formal/mrb_ram_1r1w_model.sv
formal/mrb_tblver_formal.sv

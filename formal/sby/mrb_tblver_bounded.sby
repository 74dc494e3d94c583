[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D TBLVER_BOUNDED mrb_pkg.sv mrb_prio_enc.sv mrb_ram_1r1w_model.sv mrb_tblver_select.sv mrb_tblver_entries.sv mrb_tblver.sv mrb_tblver_formal.sv --top mrb_tblver_formal
prep -top mrb_tblver_formal

[files]
rtl/mrb_pkg.sv
rtl/mrb_prio_enc.sv
formal/mrb_ram_1r1w_model.sv
rtl/mrb_tblver_select.sv
rtl/mrb_tblver_entries.sv
rtl/mrb_tblver.sv
formal/mrb_tblver_formal.sv

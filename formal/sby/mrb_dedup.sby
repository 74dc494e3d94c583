[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang fakeram7_128x64.sv mrb_pkg.sv mrb_ram_sp.sv mrb_dedup.sv mrb_dedup_formal.sv --top mrb_dedup_formal
prep -top mrb_dedup_formal

[files]
formal/fakeram7_128x64.sv
rtl/mrb_pkg.sv
rtl/mrb_ram_sp.sv
rtl/mrb_dedup.sv
formal/mrb_dedup_formal.sv

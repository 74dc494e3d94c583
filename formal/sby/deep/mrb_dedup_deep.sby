# The mrb_dedup harness of formal/sby/mrb_dedup.sby, bounded from reset at depth 15.
[options]
mode bmc
depth 15

[engines]
smtbmc bitwuzla

[script]
read_slang fakeram7_128x64.sv mrb_dedup_props.sv mrb_dedup_formal.sv -y rtl --top mrb_dedup_formal
prep -top mrb_dedup_formal

[files]
rtl
formal/fakeram7_128x64.sv
formal/mrb_dedup_props.sv
formal/mrb_dedup_formal.sv

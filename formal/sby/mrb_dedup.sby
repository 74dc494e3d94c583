# Bounded from reset at depth 13 on 2 window entries, 64 followers per pipe and keys of 2 tables,
# 2 versions and 2 rows. The next step took more than 3 min of bitwuzla time on its own.
[options]
mode bmc
depth 13

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL fakeram7_128x64.sv mrb_dedup_props.sv mrb_dedup_formal.sv -y rtl --top mrb_dedup_formal
prep -top mrb_dedup_formal

[files]
rtl
formal/fakeram7_128x64.sv
formal/mrb_dedup_props.sv
formal/mrb_dedup_formal.sv

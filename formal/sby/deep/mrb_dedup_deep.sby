# The mrb_dedup harness, bounded from reset at depth 14. Step 13 took 3.4 min of bitwuzla time, and
# step 14 was undecided after 11 min.
[options]
mode bmc
depth 14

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

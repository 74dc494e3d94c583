# Retire-at-zero by k-induction, with the order invariants of the count entries. The one run made
# passed its base case in 25 s and had not decided the induction step after 10 min.
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D TBLVER_BOUNDED -D TBLVER_RETIRE mrb_ram_1r1w_model.sv mrb_tblver_formal.sv -y rtl --top mrb_tblver_formal
prep -top mrb_tblver_formal

[files]
rtl
formal/mrb_ram_1r1w_model.sv
formal/mrb_tblver_formal.sv

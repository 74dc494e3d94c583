[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL fakeregfile_32x46.sv mrb_axim_write_formal.sv -y rtl --top mrb_axim_write_formal
hierarchy -top mrb_axim_write_formal
cutpoint -blackbox
prep -top mrb_axim_write_formal

[files]
rtl
formal/fakeregfile_32x46.sv
formal/mrb_axim_write_formal.sv

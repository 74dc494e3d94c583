[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang fakeregfile_32x46.sv mrb_pkg.sv mrb_axim_pkg.sv mrb_fifo.sv mrb_prio_enc.sv mrb_rr_arb.sv mrb_ram_1r1w.sv mrb_axim_write.sv mrb_axim_write_formal.sv --top mrb_axim_write_formal
hierarchy -top mrb_axim_write_formal
cutpoint -blackbox
prep -top mrb_axim_write_formal

[files]
formal/fakeregfile_32x46.sv
rtl/mrb_pkg.sv
rtl/mrb_axim_pkg.sv
rtl/mrb_fifo.sv
rtl/mrb_prio_enc.sv
rtl/mrb_rr_arb.sv
rtl/mrb_ram_1r1w.sv
rtl/mrb_axim_write.sv
formal/mrb_axim_write_formal.sv

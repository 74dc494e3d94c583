rtl/mrb_pkg.sv
rtl/mrb_axim_pkg.sv
rtl/mrb_fifo.sv
rtl/mrb_ram_sp.sv
rtl/mrb_ram_1r1w.sv
rtl/mrb_prio_enc.sv
rtl/mrb_rr_arb.sv
rtl/mrb_axim_issue.sv
rtl/mrb_axim_resp.sv
rtl/mrb_axim_write.sv
rtl/mrb_axim.sv
syn/mrb_layout_axim_train.sv

rtl/mrb_ram_sp.sv
rtl/mrb_ram_1r1w.sv
syn/mrb_layout_rams.sv

[gold]
read_liberty -lib /opt/orfs/flow/platforms/asap7/lib/NLDM/fakeregfile_32x46.lib /opt/orfs/flow/platforms/asap7/lib/NLDM/fakeregfile_64x64.lib /opt/orfs/flow/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
read_slang rtl/mrb_pkg.sv rtl/mrb_axim_pkg.sv rtl/mrb_fifo.sv rtl/mrb_rr_arb.sv rtl/mrb_ram_1r1w.sv rtl/mrb_axim_write.sv --top mrb_axim_write
prep -top mrb_axim_write
memory_map

[gate]
read_liberty -lib /opt/orfs/flow/platforms/asap7/lib/NLDM/fakeregfile_32x46.lib /opt/orfs/flow/platforms/asap7/lib/NLDM/fakeregfile_64x64.lib /opt/orfs/flow/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
read_slang rtl/mrb_pkg.sv rtl/mrb_axim_pkg.sv rtl/mrb_fifo.sv rtl/mrb_rr_arb.sv rtl/mrb_ram_1r1w.sv mutant/mrb_axim_write.sv --top mrb_axim_write
prep -top mrb_axim_write
memory_map

# the register loads in cycles without a response, and is read only behind b_valid_q
[match mrb_axim_write]
gold-nomatch b_valid_q
gate-nomatch b_valid_q
gold-nomatch b_q
gate-nomatch b_q
gold-nomatch b_index
gate-nomatch b_index
gold-nomatch b_bad
gate-nomatch b_bad
gold-nomatch b_run
gate-nomatch b_run
gold-nomatch finish
gate-nomatch finish

[strategy sat]
use sat
depth 5

# the stored response is only compared behind its valid bit, which needs induction over both
[strategy sby]
use sby
depth 4
engine smtbmc yices

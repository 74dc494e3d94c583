# blocks laid out first and placed as macros in the layout of their unit, by
# module name; a block takes the parameters it has inside the unit, given here
# where they are not the unit's own Cfg
PNR_BLOCKS_mrb_dequant := mrb_dequant_lane
PNR_BLOCKS_mrb_axim := mrb_axim_resp
PNR_BLOCKS_mrb_rowlock := mrb_rowlock_hold
PNR_BLOCK_PARAMS_mrb_rowlock_mrb_rowlock_hold := NumLocks 34 Depth 26
PNR_BLOCKS_mrb_fetch_bags := mrb_ram_1r1w
PNR_BLOCK_PARAMS_mrb_fetch_bags_mrb_ram_1r1w := Width 512 Depth 4

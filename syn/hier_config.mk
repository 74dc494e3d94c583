# flow settings of the hierarchical layouts: a block keeps M6 and M7 free, so
# the parent routes and runs its power stripes over it
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

hier_dir := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

ifeq ($(HIER_ROLE),block)
export MAX_ROUTING_LAYER = M5
export PDN_TCL = $(hier_dir)/hier_block_pdn.tcl
endif

# each block's abstract is read from its own run under HIER_BLOCKS_HOME, its
# Liberty model at WC and BC in the corner of the same name
ifeq ($(HIER_ROLE),parent)
hier_results = $(HIER_BLOCKS_HOME)/$(1)/results/$(PLATFORM)/$(1)/base/$(1)
export ADDITIONAL_LEFS += $(foreach b,$(HIER_BLOCKS),$(call hier_results,$(b)).lef)
export SYNTH_CANONICALIZE_TCL = $(hier_dir)/hier_canonicalize.tcl
# the elaboration step reads the blocks as black boxes, because its hierarchy
# check refuses the parameters of an instance on a Liberty cell
ifneq ($(filter do-yosys-canonicalize,$(MAKECMDGOALS)),)
export SYNTH_BLACKBOXES = $(HIER_BLOCKS)
else
export ADDITIONAL_LIBS += $(foreach b,$(HIER_BLOCKS),$(call hier_results,$(b))_WC.lib)
endif
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(foreach m,$(macros),$(PLATFORM_DIR)/lib/NLDM/$(m).lib) \
	$(foreach b,$(HIER_BLOCKS),$(call hier_results,$(b))_BC.lib)
export ADDITIONAL_GDS += $(foreach b,$(HIER_BLOCKS),$(dir $(call hier_results,$(b)))6_final.gds)
export PDN_TCL = $(hier_dir)/hier_parent_pdn.tcl
export MACRO_PLACEMENT_TCL = $(hier_dir)/hier_macro_place.tcl
export HIER_MACRO_CHANNEL ?= 4
endif

export HIER_ROLE
export HIER_BLOCKS

export PLATFORM = asap7

syn_dir := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
repo_dir := $(abspath $(syn_dir)/..)

# design or unit
export DESIGN_NAME ?= mrb_infer
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export FILE_LIST ?= $(repo_dir)/rtl/mrb_infer.f
export SDC_FILE = $(syn_dir)/constraint.sdc

# the file list holds paths relative to the repository
export VERILOG_FILES = $(addprefix $(repo_dir)/,$(filter %.sv %.v,$(file < $(FILE_LIST))))
export SYNTH_HDL_FRONTEND = slang

# synthesis
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(syn_dir)/share_modules.tcl
export ADDER_MAP_FILE :=

# the RAM wrappers map arrays over 4,096 bits onto these macros
macros := fakeram7_128x64 fakeram7_256x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(macros),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(macros),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export SYNTH_MEMORY_MAX_BITS = 4096

# every module keeps its own hierarchy, so the report can give area per unit
export SYNTH_HIERARCHICAL ?= 1

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and macros
export CORE_UTILIZATION ?= 40
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# a unit laid out alone brings every port of the unit to the die edge, so
# pins may sit on every track
export PLACE_PINS_ARGS ?= -min_distance 1 -min_distance_in_tracks

# the reset exception of the constraints ends at the clock tree
export PRE_CTS_TCL = $(syn_dir)/time_resets.tcl
export PRE_GLOBAL_ROUTE_TCL = $(syn_dir)/time_resets.tcl

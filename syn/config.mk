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
export ADDER_MAP_FILE :=

# the RAM wrappers are not mapped to fakeram yet, so a unit holding one over
# SYNTH_MEMORY_MAX_BITS is measured with SYNTH_MOCK_LARGE_MEMORIES=1, which
# cuts the array to one row and drops the paths into and out of it
export SYNTH_MOCK_LARGE_MEMORIES ?= 0

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and macros
export CORE_UTILIZATION ?= 40
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

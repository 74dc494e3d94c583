VARIANT ?= infer
SEED ?= 1
TEST ?=
UNITS ?= 1
TOPS ?= 1
PLUSARGS ?=
COVERAGE ?= 1
JOBS ?= $(shell nproc)

TOP := mrb_$(VARIANT)
FILELIST := rtl/$(TOP).f
BUILD := build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

VARIANTS := infer train

.PHONY: all lint lint-verilator lint-slang lint-header elab test coverage perf mutants model formal formal-deep synth pnr pnr-report pnr-size pnr-blocks pnr-block pnr-blocks-size gates gates-top gates-top-netlist clean

all: lint test elab

lint: lint-verilator lint-slang lint-header

lint-header:
	@echo "lint: register header"
	@gcc -std=c11 -Wall -Wextra -Werror -fsyntax-only -Isw sw/mrb_regs_check.c

lint-verilator:
	@for variant in $(VARIANTS); do \
	  echo "lint: verilator mrb_$$variant"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/mrb_$$variant.f --top-module mrb_$$variant || exit 1; \
	done

lint-slang:
	@for variant in $(VARIANTS); do \
	  echo "lint: slang mrb_$$variant"; \
	  $(SLANG) -q -f rtl/mrb_$$variant.f --top mrb_$$variant --error-limit 20 -Werror || exit 1; \
	done

# the RAM wrappers instantiate the platform's SRAM macros when synthesized, so elaboration
# takes them as black boxes from their liberty files
MACRO_LIBS = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_*.lib \
	$(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_*.lib)
ELAB_MACROS = $(foreach lib,$(MACRO_LIBS),read_liberty -lib $(lib);)

# the variants elaborate side by side
elab:
	@mkdir -p $(BUILD)/elab
	@pids=; \
	for variant in $(VARIANTS); do \
	  echo "elab: yosys mrb_$$variant"; \
	  (TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/mrb_$$variant.log -p "$(ELAB_MACROS) \
	    read_slang -f rtl/mrb_$$variant.f --top mrb_$$variant; tcl syn/elab.tcl" >/dev/null 2>&1 || \
	    { echo "elab: mrb_$$variant failed, see $(BUILD)/elab/mrb_$$variant.log"; exit 1; }) & \
	  pids="$$pids $$!"; \
	done; \
	status=0; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	exit $$status

test:
	@VARIANT=$(VARIANT) SEED=$(SEED) TEST=$(TEST) JOBS=$(JOBS) BUILD=$(BUILD) UNITS=$(UNITS) TOPS=$(TOPS) \
	  COVERAGE=$(COVERAGE) PLUSARGS='$(PLUSARGS)' bash dv/run_tests.sh

# merges the data of the unit tests and both variants' top-level tests, as .ci/run places them
UNITS_BUILD ?= $(BUILD)
TRAIN_BUILD ?= $(BUILD)/train

coverage:
	@python3 dv/coverage/report.py --seed $(SEED) --units dv/tests/units.list $(UNITS_BUILD)/coverage \
	  --tests dv/tests/infer.list $(BUILD)/coverage --tests dv/tests/train.list $(TRAIN_BUILD)/coverage \
	  --exclusions dv/coverage/exclusions.txt --known dv/tests/known_failures.list --work $(BUILD)/coverage_report

perf:
	@for test in perf_arrival_bf16 perf_determ_bf16; do \
	  VARIANT=$(VARIANT) SEED=$(SEED) TEST=$$test JOBS=$(JOBS) BUILD=$(BUILD) bash dv/run_tests.sh || exit 1; \
	  grep -h "util=" $(BUILD)/test/logs/$${test}_*.log || exit 1; \
	done

mutants:
	@JOBS=$(JOBS) MUTANTS="$(MUTANTS)" COVERAGE=$(COVERAGE) bash dv/mutants/run.sh

model:
	@mkdir -p $(BUILD)/model
	@for model in formal/murphi/*.m; do \
	  name=$$(basename $$model .m); \
	  echo "model: $$name"; \
	  rumur --output $(BUILD)/model/$$name.c $$model || exit 1; \
	  gcc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread || exit 1; \
	  timeout 300 $(BUILD)/model/$$name || exit 1; \
	done

# the proofs, then the planted faults of formal/faults.tsv against them
formal:
	@JOBS=$(JOBS) BUILD=$(BUILD) PROOFS="$(PROOFS)" bash formal/run.sh; proofs=$$?; \
	JOBS=$(JOBS) BUILD=$(BUILD) PROOFS="$(PROOFS)" bash formal/faults.sh; faults=$$?; \
	[ $$proofs -eq 0 ] && [ $$faults -eq 0 ]

# the longer runs, outside CI
formal-deep:
	@SBY_DIR=formal/sby/deep FORMAL_TIMEOUT=3600 JOBS=$(JOBS) BUILD=$(BUILD)/deep PROOFS="$(PROOFS)" \
	  bash formal/run.sh

FLOW_HOME ?= /opt/orfs/flow
UNIT ?=
SYN_CORES ?= 3
SYN_BUILD := $(BUILD)/syn/$(UNIT)
SYN_LEVELS ?= 3
SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(UNIT) FILE_LIST=$(CURDIR)/$(FILELIST) \
	WORK_HOME=$(CURDIR)/$(SYN_BUILD) NUM_CORES=$(SYN_CORES)

# units of the bottom-up run, each mapped by its own flow run, at most
# SYN_JOBS at once; the fetch unit goes by its parts to even out the runs
SYN_JOBS ?= 3
SYN_UNITS_infer := mrb_regs mrb_qsched mrb_fetch_bags mrb_fetch_job mrb_fetch_slots \
	mrb_fetch_issue mrb_tblver mrb_rowlock mrb_dedup mrb_cache mrb_axim mrb_pool mrb_dequant mrb_out
SYN_UNITS_train := $(SYN_UNITS_infer) mrb_optim
SYN_UNITS ?= $(SYN_UNITS_$(VARIANT))

# with UNIT, one flow run of that module (the variant's top gives the flat
# run); without it, the whole variant bottom up, and SYN_RESUME=1 runs again
# only the units whose split design changed and times the variant again;
# without UNIT or VARIANT, both variants in turn
synth:
ifeq ($(UNIT)$(origin VARIANT),file)
	@status=0; \
	for variant in $(VARIANTS); do \
	  $(MAKE) --no-print-directory synth VARIANT=$$variant || status=1; \
	done; \
	exit $$status
else ifeq ($(UNIT),)
	@[ -n "$(SYN_RESUME)" ] || rm -rf $(BUILD)/syn/$(TOP)_bottom_up
	@FLOW_HOME=$(FLOW_HOME) FILELIST=$(FILELIST) SYN_CORES=$(SYN_CORES) SYN_JOBS=$(SYN_JOBS) SYN_RESUME=$(SYN_RESUME) \
	  SYN_UNITS="$(SYN_UNITS)" bash syn/bottom_up.sh $(TOP) $(CURDIR)/$(BUILD)/syn/$(TOP)_bottom_up
else
	@rm -rf $(SYN_BUILD)
	@mkdir -p $(SYN_BUILD)
	@echo "synth: $(UNIT) on asap7, log in $(SYN_BUILD)/flow.log"
	@$(SYN_FLOW) synth > $(SYN_BUILD)/flow.log 2>&1 || { tail -20 $(SYN_BUILD)/flow.log; exit 1; }
	@$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/unit_timing.tcl \
	  UNIT_REPORT=$(CURDIR)/$(SYN_BUILD)/report.txt UNIT_LEVELS=$(SYN_LEVELS) >> $(SYN_BUILD)/flow.log 2>&1 || \
	  { tail -20 $(SYN_BUILD)/flow.log; exit 1; }
	@bash syn/unit_summary.sh $(SYN_BUILD)/report.txt $(UNIT)
endif

# layouts run unit by unit at the sizes of PNR_CFG, from the same config and
# constraints as synthesis, and a train run sets Train in the units that have
# it (mrb_layout_rams holds one array on every macro the RAM wrappers use)
# the clock pin placement is given here, as a layout setting alone, so that
# a change to it does not rerun the synthesis units that compare syn/config.mk
PNR_CFG ?= mrb_pkg::MrbLayoutCfg
PNR_CORES ?= 4
PNR_JOBS ?= 1
PNR_BUILD := $(BUILD)/pnr/$(VARIANT)/$(UNIT)
PNR_TRAIN := $(if $(filter train,$(VARIANT)),1,0)
PNR_FILELIST = $(if $(wildcard syn/$(UNIT).f),syn/$(UNIT).f,$(FILELIST))
PNR_PARAMS_train_mrb_tblver := ReleaseLanes mrb_pkg::CountReleaseLanes
PNR_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(UNIT) FILE_LIST=$(CURDIR)/$(PNR_FILELIST) \
	WORK_HOME=$(abspath $(PNR_BUILD)) NUM_CORES=$(PNR_CORES) SYNTH_HIERARCHICAL=0 \
	PRE_IO_PLACEMENT_TCL=$(CURDIR)/syn/clock_pin.tcl \
	VERILOG_TOP_PARAMS="Cfg $(PNR_CFG) Train $(PNR_TRAIN) $(PNR_PARAMS_$(VARIANT)_$(UNIT))"
PNR_CELLS = sed -n 's/^ *\([0-9][0-9]*\) *[0-9.E+-]* *cells$$/\1/p' \
	$(PNR_BUILD)/reports/asap7/$(UNIT)/base/synth_stat.txt | tail -1
PNR_AREA = sed -n 's/^ *[0-9][0-9]* *\([0-9.E+-]*\) *cells$$/\1/p' \
	$(PNR_BUILD)/reports/asap7/$(UNIT)/base/synth_stat.txt | tail -1
PNR_PINS = sed -n '/^module $(UNIT)(/,/^endmodule/{s/^ *\(input\|output\) *\[\([0-9]*\):\([0-9]*\)\].*/\2 \3/p; \
	s/^ *\(input\|output\) *[^ []*;$$/0 0/p}' $(PNR_BUILD)/results/asap7/$(UNIT)/base/1_2_yosys.v | \
	awk '{bits += $$1 - $$2 + 1} END {print bits}'
# a unit whose port bits need more die edge than the default utilization
# gives is spread out, so that every pin has a track (0.048 um on M4 and M5)
# with 5% to spare
PNR_UTILIZATION := $(shell sed -n 's/^export CORE_UTILIZATION ?= *//p' syn/config.mk)
PNR_FIT_PINS = awk -v pins=$$pins -v area=$$area -v most=$(PNR_UTILIZATION) \
	'BEGIN {side = pins * 0.048 * 1.05 / 4; fit = int(100 * area / (side * side)); print (fit < most ? fit : most)}'
# larger units stop after synthesis, to keep a layout within the memory of the
# machine; the specification lays a block out whole up to 40,000 cells
PNR_MAX_CELLS ?= 20000
PNR_SPEC_CELLS := 40000

# a unit with the same RTL in both variants is laid out once, under infer
PNR_UNITS_shared := mrb_layout_rams mrb_qsched mrb_fetch_slots mrb_fetch_bags mrb_fetch_issue \
	mrb_dedup mrb_rowlock mrb_cache mrb_dequant mrb_pool
PNR_UNITS_infer := mrb_regs mrb_tblver mrb_fetch_job mrb_axim mrb_out $(PNR_UNITS_shared)
PNR_UNITS_train := mrb_regs mrb_tblver mrb_fetch_job mrb_layout_axim_train mrb_out mrb_optim \
	$(PNR_UNITS_shared)
PNR_UNITS ?= $(PNR_UNITS_$(VARIANT))
ifeq ($(origin VARIANT),file)
PNR_RUNS := $(addprefix infer.,$(PNR_UNITS_infer)) \
	$(addprefix train.,$(filter-out $(PNR_UNITS_shared),$(PNR_UNITS_train)))
else
PNR_RUNS := $(addprefix $(VARIANT).,$(PNR_UNITS))
endif

# with UNIT, one layout and the reset check of its netlist; without it, every
# unit of VARIANT, or of both variants without VARIANT, PNR_JOBS at a time
pnr:
ifeq ($(UNIT),)
	@rm -f $(foreach run,$(PNR_RUNS),$(BUILD)/pnr/$(subst .,/,$(run)).status)
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(if $(filter-out 1,$(PNR_JOBS)),-Otarget) \
	  $(addprefix pnr-run.,$(PNR_RUNS)); \
	failed=; \
	for run in $(PNR_RUNS); do \
	  grep -qx pass $(BUILD)/pnr/$$(echo $$run | tr . /).status 2>/dev/null || failed="$$failed $$run"; \
	done; \
	echo "pnr: $$(( $(words $(PNR_RUNS)) - $$(echo $$failed | wc -w) )) of $(words $(PNR_RUNS)) layouts pass"; \
	[ -z "$$failed" ] || { echo "pnr: failed or not laid out:$$failed"; exit 1; }
else
	@[ $(PNR_MAX_CELLS) -le $(PNR_SPEC_CELLS) ] || \
	  { echo "pnr: PNR_MAX_CELLS ($(PNR_MAX_CELLS)) is over the $(PNR_SPEC_CELLS) cells of a whole layout"; exit 1; }
	@[ "$(VARIANT)$(UNIT)" != trainmrb_axim ] || \
	  { echo "pnr: mrb_axim of mrb_train has write channels, lay it out as mrb_layout_axim_train"; exit 1; }
	@rm -rf $(PNR_BUILD)
	@mkdir -p $(PNR_BUILD)
	@echo "pnr: $(UNIT) ($(VARIANT)) at $(PNR_CFG) on asap7, log in $(PNR_BUILD)/flow.log"
	@start=$$(date +%s); \
	$(PNR_FLOW) synth > $(PNR_BUILD)/flow.log 2>&1 || { tail -20 $(PNR_BUILD)/flow.log; exit 1; }; \
	cells=$$($(PNR_CELLS)); \
	[ -n "$$cells" ] || { echo "pnr: $(UNIT) cell count not found"; exit 1; }; \
	[ $$cells -le $(PNR_MAX_CELLS) ] || \
	  { echo "pnr: $(UNIT) ($(VARIANT)) is not laid out, it has $$cells cells after synthesis," \
	    "more than PNR_MAX_CELLS ($(PNR_MAX_CELLS))"; exit 1; }; \
	pins=$$($(PNR_PINS)); area=$$($(PNR_AREA)); utilization=$$($(PNR_FIT_PINS)); \
	[ -n "$$pins" ] && [ "$$utilization" -gt 0 ] || { echo "pnr: $(UNIT) port bits or area not found"; exit 1; }; \
	[ $$utilization -eq $(PNR_UTILIZATION) ] || \
	  echo "pnr: $(UNIT) has $$pins port bits, so its core utilization is $$utilization%"; \
	$(MAKE) --no-print-directory gates VARIANT=$(VARIANT) UNIT=$(UNIT); gates=$$?; \
	$(PNR_FLOW) finish CORE_UTILIZATION=$$utilization >> $(PNR_BUILD)/flow.log 2>&1 || \
	  { tail -20 $(PNR_BUILD)/flow.log; exit 1; }; \
	echo $$(($$(date +%s) - start)) > $(PNR_BUILD)/elapsed_s.txt; \
	$(MAKE) --no-print-directory pnr-report VARIANT=$(VARIANT) UNIT=$(UNIT) && [ $$gates -eq 0 ]
endif

# one layout of make pnr, which leaves its outcome beside the unit's folder
pnr-run.%:
	@variant=$(word 1,$(subst ., ,$*)); unit=$(word 2,$(subst ., ,$*)); \
	mkdir -p $(BUILD)/pnr/$$variant; \
	if $(MAKE) --no-print-directory -j1 pnr VARIANT=$$variant UNIT=$$unit; then \
	  echo pass > $(BUILD)/pnr/$$variant/$$unit.status; \
	else \
	  echo fail > $(BUILD)/pnr/$$variant/$$unit.status; exit 1; \
	fi

# the report of a finished layout, again
pnr-report:
	@$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/layout_report.tcl \
	  LAYOUT_REPORT=$(abspath $(PNR_BUILD))/report.txt >> $(PNR_BUILD)/flow.log 2>&1 || \
	  { tail -20 $(PNR_BUILD)/flow.log; exit 1; }
	@bash syn/layout_summary.sh $(PNR_BUILD) $(UNIT)

# synthesis alone at the layout sizes, to size a unit before its layout
pnr-size:
	@rm -rf $(PNR_BUILD)
	@mkdir -p $(PNR_BUILD)
	@$(PNR_FLOW) synth > $(PNR_BUILD)/flow.log 2>&1 || { tail -20 $(PNR_BUILD)/flow.log; exit 1; }
	@cells=$$($(PNR_CELLS)); \
	  [ -n "$$cells" ] || { echo "pnr-size: $(UNIT) cell count not found"; exit 1; }; \
	  echo "pnr-size: $(UNIT) $$cells cells at $(PNR_CFG)"

# a unit laid out from blocks: each block of syn/blocks.mk is laid out, checked
# and abstracted (LEF and Liberty at WC and BC) first, and the unit is then laid
# out with the blocks as macros, from the same config and constraints
include syn/blocks.mk
HIER_BUILD := $(BUILD)/pnr-blocks/$(VARIANT)/$(UNIT)
HIER_BLOCKS = $(PNR_BLOCKS_$(UNIT))
HIER_MAX_CELLS ?= 40000
HIER_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/hier_config.mk FILE_LIST=$(CURDIR)/$(PNR_FILELIST) \
	NUM_CORES=$(PNR_CORES)
HIER_PARAMS = Cfg $(PNR_CFG) Train $(PNR_TRAIN)
HIER_CELLS = sed -n 's/^ *\([0-9][0-9]*\) *[0-9.E+-]* *cells$$/\1/p' \
	$(1)/reports/asap7/$(2)/base/synth_stat.txt | tail -1

# one design of a hierarchical layout, $(1) its name and $(2) its role
HIER_WORK = $(abspath $(HIER_BUILD))/$(1)
HIER_DESIGN = $(HIER_FLOW) SYNTH_HIERARCHICAL=0 HIER_ROLE=$(2) \
	VERILOG_TOP_PARAMS="$(HIER_PARAMS) $(PNR_BLOCK_PARAMS_$(UNIT)_$(1))" \
	HIER_BLOCKS="$(HIER_BLOCKS)" HIER_BLOCKS_HOME=$(abspath $(HIER_BUILD)) \
	DESIGN_NAME=$(1) WORK_HOME=$(call HIER_WORK,$(1))
define HIER_RUN
	rm -rf $(call HIER_WORK,$(1)); mkdir -p $(call HIER_WORK,$(1)); \
	log=$(call HIER_WORK,$(1))/flow.log; \
	echo "pnr-blocks: $(1) ($(2)) at $(PNR_CFG) on asap7, log in $$log"; \
	start=$$(date +%s); \
	$(call HIER_DESIGN,$(1),$(2)) synth > $$log 2>&1 || { tail -20 $$log; exit 1; }; \
	cells=$$($(call HIER_CELLS,$(call HIER_WORK,$(1)),$(1))); \
	[ -n "$$cells" ] || { echo "pnr-blocks: $(1) cell count not found"; exit 1; }; \
	echo "pnr-blocks: $(1) has $$cells cells after synthesis"; \
	[ $$cells -le $(HIER_MAX_CELLS) ] || \
	  { echo "pnr-blocks: $(1) has $$cells cells after synthesis, more than HIER_MAX_CELLS ($(HIER_MAX_CELLS))"; exit 1; }; \
	$(call HIER_DESIGN,$(1),$(2)) finish >> $$log 2>&1 || { tail -20 $$log; exit 1; }; \
	echo $$(($$(date +%s) - start)) > $(call HIER_WORK,$(1))/elapsed_s.txt; \
	$(call HIER_DESIGN,$(1),$(2)) run RUN_SCRIPT=$(CURDIR)/syn/layout_report.tcl \
	  LAYOUT_REPORT=$(call HIER_WORK,$(1))/report.txt >> $$log 2>&1 || { tail -20 $$log; exit 1; }
endef

pnr-blocks:
	@[ -n "$(UNIT)" ] || { echo "pnr-blocks: UNIT is required"; exit 1; }
	@[ -n "$(HIER_BLOCKS)" ] || { echo "pnr-blocks: syn/blocks.mk names no blocks of $(UNIT)"; exit 1; }
	@mkdir -p $(HIER_BUILD)
	@status=0; \
	for block in $(HIER_BLOCKS); do \
	  $(MAKE) --no-print-directory pnr-block VARIANT=$(VARIANT) UNIT=$(UNIT) BLOCK=$$block || status=1; \
	done; \
	[ $$status -eq 0 ] || { echo "pnr-blocks: a block of $(UNIT) failed, so $(UNIT) is not laid out"; exit 1; }
	@$(call HIER_RUN,$(UNIT),parent); \
	$(call HIER_DESIGN,$(UNIT),parent) run RUN_SCRIPT=$(CURDIR)/syn/hier_check.tcl \
	  HIER_CHECK=$(call HIER_WORK,$(UNIT))/blocks.txt >> $$log 2>&1 || { tail -20 $$log; exit 1; }
	@status=0; \
	bash syn/layout_summary.sh $(HIER_BUILD)/$(UNIT) $(UNIT) || status=1; \
	check=$(HIER_BUILD)/$(UNIT)/blocks.txt; \
	instances=$$(sed -n 's/^block_instances \([0-9]*\)$$/\1/p' $$check); \
	open=$$(sed -n 's/^open_block_inputs \([0-9]*\).*/\1/p' $$check); \
	[ -n "$$instances" ] && [ -n "$$open" ] || { echo "pnr-blocks: $$check does not parse"; exit 1; }; \
	echo "$(UNIT) block_instances=$$instances open_block_inputs=$$open"; \
	[ $$instances -gt 0 ] || { echo "pnr-blocks: $(UNIT) holds no block"; status=1; }; \
	[ $$open -eq 0 ] || { echo "pnr-blocks: $(UNIT) leaves block inputs open: $$(grep open_block_inputs $$check)"; status=1; }; \
	exit $$status

# one block of UNIT, and its abstract for the layout of UNIT; with
# PNR_BLOCKS_KEEP=1 a block whose abstract is there is checked again, not rerun
PNR_BLOCKS_KEEP ?= 0
HIER_ABSTRACT = $(addprefix $(HIER_BUILD)/$(1)/results/asap7/$(1)/base/$(1),.lef _WC.lib _BC.lib)
pnr-block:
	@[ -n "$(BLOCK)" ] || { echo "pnr-block: BLOCK is required"; exit 1; }
	@if [ "$(PNR_BLOCKS_KEEP)" = 1 ] && ls $(call HIER_ABSTRACT,$(BLOCK)) > /dev/null 2>&1; then \
	  echo "pnr-blocks: $(BLOCK) kept from its last run"; \
	else \
	  $(call HIER_RUN,$(BLOCK),block); \
	  $(call HIER_DESIGN,$(BLOCK),block) generate_abstract >> $$log 2>&1 || { tail -20 $$log; exit 1; }; \
	fi
	@ls $(call HIER_ABSTRACT,$(BLOCK)) > /dev/null || { echo "pnr-blocks: $(BLOCK) has no abstract"; exit 1; }
	@bash syn/layout_summary.sh $(HIER_BUILD)/$(BLOCK) $(BLOCK)

# hierarchical synthesis at the layout sizes, and the cells of the unit by
# module with those that its blocks leave in it
pnr-blocks-size:
	@[ -n "$(UNIT)" ] || { echo "pnr-blocks-size: UNIT is required"; exit 1; }
	@rm -rf $(HIER_BUILD)/size
	@mkdir -p $(HIER_BUILD)/size
	@$(HIER_FLOW) SYNTH_HIERARCHICAL=1 VERILOG_TOP_PARAMS="$(HIER_PARAMS)" DESIGN_NAME=$(UNIT) \
	  WORK_HOME=$(abspath $(HIER_BUILD))/size synth > $(HIER_BUILD)/size/flow.log 2>&1 || { tail -20 $(HIER_BUILD)/size/flow.log; exit 1; }
	@python3 syn/hier_size.py $(HIER_BUILD)/size/results/asap7/$(UNIT)/base/1_2_yosys.v $(UNIT) $(HIER_BLOCKS)

# one unit's netlist from make pnr or make pnr-size, from X through reset in
# Icarus on the platform's cell models and the macro models of dv/models, whose
# build copies leave out the concurrent assertions that Icarus does not parse
GATES_BUILD := $(BUILD)/gates/$(VARIANT)/$(UNIT)
GATES_NETLIST ?= $(PNR_BUILD)/results/asap7/$(UNIT)/base/1_2_yosys.v
CELL_MODELS = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/,asap7sc7p5t_AO_RVT_TT_201020.v \
	asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
	asap7sc7p5t_SIMPLE_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v)

gates:
	@[ -n "$(UNIT)" ] || { echo "gates: UNIT is required"; exit 1; }
	@[ -f $(GATES_NETLIST) ] || { echo "gates: $(GATES_NETLIST) is missing, run make pnr-size UNIT=$(UNIT) first"; exit 1; }
	@rm -rf $(GATES_BUILD)
	@mkdir -p $(GATES_BUILD)/models
	@for model in $$(cat dv/models/models.f); do \
	  sed -E '/^\s*mrb_\w+ :$$/d; /^\s*assert property .*;$$/d' $$model > $(GATES_BUILD)/models/$$(basename $$model); \
	done
	@SLANG=$(SLANG) python3 syn/reset_bench.py $(GATES_NETLIST) $(firstword $(wildcard rtl/$(UNIT).sv syn/$(UNIT).sv)) $(UNIT) \
	  --package rtl/mrb_pkg.sv \
	  > $(GATES_BUILD)/tb_reset.v
	@iverilog -g2012 -o $(GATES_BUILD)/tb_reset -s tb_reset $(GATES_BUILD)/tb_reset.v $(GATES_NETLIST) \
	  $(CELL_MODELS) $(GATES_BUILD)/models/*.sv > $(GATES_BUILD)/build.log 2>&1 || \
	  { grep -v "sorry: ifnone" $(GATES_BUILD)/build.log | tail -20; exit 1; }
	@vvp -n $(GATES_BUILD)/tb_reset > $(GATES_BUILD)/run.log 2>&1; status=$$?; \
	grep "^reset:" $(GATES_BUILD)/run.log; \
	[ $$status -eq 0 ] && grep -q "^reset: $(UNIT) passed" $(GATES_BUILD)/run.log

# top-level tests (TEST, or the whole list) with one unit as its synthesized
# netlist at the variant's parameters, on the cell models and the macro models
# of dv/models; without GATES_TOP_NETLIST the unit is split from the variant
# and synthesized alone, and kept while its split design and the flow settings
# are unchanged
GATES_TOP_BUILD := $(BUILD)/gates_top/$(VARIANT)/$(UNIT)
GATES_TOP_SYN := $(GATES_TOP_BUILD)/syn
GATES_TOP_OWN := $(GATES_TOP_SYN)/$(UNIT)/results/asap7/$(UNIT)/base/1_3_repaired.v
GATES_TOP_NETLIST ?= $(GATES_TOP_OWN)
GATES_TOP_TB := $(GATES_TOP_BUILD)/tb
GATES_TOP_INPUTS := $(addprefix rtl/,$(notdir $(filter rtl/%,$(file < $(FILELIST))))) \
	$(wildcard syn/*.tcl syn/*.sh syn/*.mk syn/*.sdc)

ifneq ($(filter gates-top gates-top-netlist,$(MAKECMDGOALS)),)
ifeq ($(UNIT),)
$(error gates-top: UNIT is required)
endif
endif

gates-top: $(GATES_TOP_NETLIST)
	@rm -rf $(GATES_TOP_TB)
	@mkdir -p $(GATES_TOP_TB)/netlist
	@grep -vx "rtl/$(UNIT).sv" $(FILELIST) > $(GATES_TOP_TB)/$(TOP).f
	@python3 syn/netlist_top.py $(GATES_TOP_NETLIST) rtl/$(UNIT).sv $(UNIT) $(GATES_TOP_TB)/netlist
	@echo "gates-top: $(or $(TEST),every test) of $(TOP) with $(UNIT) from $(GATES_TOP_NETLIST)"
	@status=0; \
	/usr/bin/time -f "gates-top: build and run elapsed_s=%e peak_kib=%M" -o $(GATES_TOP_TB)/time.txt \
	  env VARIANT=$(VARIANT) SEED=$(SEED) TEST=$(TEST) JOBS=$(JOBS) BUILD=$(GATES_TOP_TB) UNITS=0 COVERAGE=0 \
	  PLUSARGS='$(PLUSARGS)' TB_FILELIST=$(GATES_TOP_TB)/$(TOP).f \
	  TB_EXTRA="+define+MRB_NETLIST_$(UNIT) $(GATES_TOP_TB)/netlist/$(UNIT)_wrapper.sv $(GATES_TOP_TB)/netlist/$(UNIT)_netlist.v $(CELL_MODELS)" \
	  bash dv/run_tests.sh || status=1; \
	cat $(GATES_TOP_TB)/time.txt; \
	if [ -n "$(TEST)" ]; then \
	  grep -h "^run time" $(GATES_TOP_TB)/test/logs/$(TEST)_$(SEED).log; \
	  grep -q "^PASS" $(GATES_TOP_TB)/test/results/$(TEST)_$(SEED) || status=1; \
	fi; \
	exit $$status

gates-top-netlist: $(GATES_TOP_NETLIST)

$(GATES_TOP_OWN): $(GATES_TOP_INPUTS)
	@grep -qx "rtl/$(UNIT).sv" $(FILELIST) || { echo "gates-top: $(UNIT) is not in $(FILELIST)"; exit 1; }
	@mkdir -p $(GATES_TOP_SYN)
	@echo "gates-top: $(UNIT) split from $(TOP) and synthesized, log in $(GATES_TOP_SYN)/synth.log"
	@FLOW_HOME=$(FLOW_HOME) FILELIST=$(FILELIST) SYN_CORES=$(SYN_CORES) SYN_JOBS=1 SYN_UNITS=$(UNIT) SYN_UNITS_ONLY=1 \
	  bash syn/bottom_up.sh $(TOP) $(abspath $(GATES_TOP_SYN)) > $(GATES_TOP_SYN)/synth.log 2>&1 || \
	  { tail -20 $(GATES_TOP_SYN)/synth.log; exit 1; }
	@grep "^synth:" $(GATES_TOP_SYN)/synth.log
	@[ -s $@ ] || { echo "gates-top: $@ was not written"; exit 1; }
	@touch $@

clean:
	rm -rf $(BUILD)

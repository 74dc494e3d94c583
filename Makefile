VARIANT ?= infer
SEED ?= 1
TEST ?=
JOBS ?= $(shell nproc)

TOP := mrb_$(VARIANT)
FILELIST := rtl/$(TOP).f
BUILD := build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

VARIANTS := infer

.PHONY: all lint lint-verilator lint-slang lint-header elab test perf mutants model synth clean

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

elab:
	@mkdir -p $(BUILD)/elab
	@for variant in $(VARIANTS); do \
	  echo "elab: yosys mrb_$$variant"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/mrb_$$variant.log -p "read_slang -f rtl/mrb_$$variant.f --top mrb_$$variant; tcl syn/elab.tcl" || exit 1; \
	done

test:
	@VARIANT=$(VARIANT) SEED=$(SEED) TEST=$(TEST) JOBS=$(JOBS) BUILD=$(BUILD) bash dv/run_tests.sh

perf:
	@for test in perf_arrival_bf16 perf_determ_bf16; do \
	  VARIANT=$(VARIANT) SEED=$(SEED) TEST=$$test JOBS=$(JOBS) BUILD=$(BUILD) bash dv/run_tests.sh || exit 1; \
	  grep -h "util=" $(BUILD)/test/logs/$${test}_*.log || exit 1; \
	done

mutants:
	@JOBS=$(JOBS) MUTANTS="$(MUTANTS)" bash dv/mutants/run.sh

model:
	@mkdir -p $(BUILD)/model
	@for model in formal/murphi/*.m; do \
	  name=$$(basename $$model .m); \
	  echo "model: $$name"; \
	  rumur --output $(BUILD)/model/$$name.c $$model || exit 1; \
	  gcc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread || exit 1; \
	  timeout 300 $(BUILD)/model/$$name || exit 1; \
	done

FLOW_HOME ?= /opt/orfs/flow
UNIT ?= $(TOP)
SYN_CORES ?= 3
SYN_BUILD := $(BUILD)/syn/$(UNIT)
SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(UNIT) \
	WORK_HOME=$(CURDIR)/$(SYN_BUILD) NUM_CORES=$(SYN_CORES)

synth:
	@rm -rf $(SYN_BUILD)
	@mkdir -p $(SYN_BUILD)
	@echo "synth: $(UNIT) on asap7, log in $(SYN_BUILD)/flow.log"
	@$(SYN_FLOW) synth > $(SYN_BUILD)/flow.log 2>&1 || { tail -20 $(SYN_BUILD)/flow.log; exit 1; }
	@$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/unit_timing.tcl \
	  UNIT_REPORT=$(CURDIR)/$(SYN_BUILD)/report.txt >> $(SYN_BUILD)/flow.log 2>&1 || \
	  { tail -20 $(SYN_BUILD)/flow.log; exit 1; }
	@bash syn/unit_summary.sh $(SYN_BUILD)/report.txt $(UNIT)

clean:
	rm -rf $(BUILD)

BUILD ?= build
export BUILD
PYTHON ?= python3
export TMPDIR ?= /tmp
export PYTHONPATH := $(CURDIR)/dv:$(PYTHONPATH)
export PYTHONDONTWRITEBYTECODE := 1

RTL_S_F := rtl/ag_prml_s.f
RTL_A_F := rtl/ag_prml_a.f
TOP := ag_prml_top
HDL_FILES := $(shell find rtl dv -name '*.v' -o -name '*.sv' | sort)

.PHONY: all lint lint-verilator lint-slang lint-format elab formal formal-regs test test-model test-model-targets lock-sweep

all: lint test elab

# LINT
lint: lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -f $(RTL_S_F)
	verilator --lint-only -Wall --top-module $(TOP) -GVARIANT=1 rtl/lint/waivers.vlt -f $(RTL_A_F)

lint-slang:
	slang --top $(TOP) -f $(RTL_S_F)
	slang --top $(TOP) -G VARIANT=1 -f $(RTL_A_F)

lint-format:
	@for file in $(HDL_FILES); do verible-verilog-format --verify $$file || exit 1; done

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	AG_VARIANT=s yosys -q -l $(BUILD)/elab/yosys_s.log -c syn/elab.tcl
	AG_VARIANT=a yosys -q -l $(BUILD)/elab/yosys_a.log -c syn/elab.tcl

# FORMAL, every proof task in parallel
FORMAL_JOBS ?= 3

formal:
	@dv/run_test.sh formal $(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) formal-vit formal-interp \
		formal-regs

# Snapshot collisions and access spacing of ag_regs
REGS_FORMAL := $(abspath $(BUILD))/formal/regs

formal-regs:
	rm -rf $(REGS_FORMAL)
	mkdir -p $(REGS_FORMAL)
	cd formal/regs && for task in prove cover; do \
		sby -f ag_regs.sby -d $(REGS_FORMAL)/$$task $$task || exit 1; \
	done

# TESTS
test: test-model test-model-targets test-vit test-interp test-top test-top-a
	@dv/summary.sh

PYTEST := $(PYTHON) -m pytest -q -p no:cacheprovider dv/agmodel/tests

test-model:
	@dv/run_test.sh test-model $(PYTEST) -m "not target"

# The customer's lock target measured on the bit-exact model in closed loop
test-model-targets:
	@dv/run_test.sh test-model-targets $(PYTEST) -m target

# Lock sweep of the model from random start points, outside CI
SWEEP_JOBS ?= 2
lock-sweep:
	cd dv/agmodel/tests && JOBS=$(SWEEP_JOBS) $(PYTHON) lock_sweep.py $(SWEEP_SETS)

include dv/vit/vit.mk
include dv/interp/interp.mk
include dv/tb/tb.mk
include syn/syn.mk
include dv/coverage/coverage.mk
include syn/pnr/pnr.mk

.PHONY: mutants summary

# MUTANTS, rows of the units whose own tests pass. Each row builds only what
# its own test or proof needs, and MUTANT_JOBS rows run at once.
MUTANT_UNITS := vit cond tr eq lvl out regs apb_bridge sync rst prml interp

mutants:
	@dv/run_test.sh mutants $(PYTHON) dv/mutants/mutants.py run $(MUTANT_UNITS)

summary:
	@dv/summary.sh

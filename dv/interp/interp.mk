BUILD ?= build
PYTHON ?= python3

# UNIT TESTBENCH
INTERP_DIR := $(BUILD)/interp
INTERP_OBJ := $(INTERP_DIR)/obj
INTERP_BIN := $(INTERP_OBJ)/tb_interp
INTERP_VECTORS := $(INTERP_DIR)/vectors
INTERP_RTL := $(sort $(wildcard rtl/ag_interp*.v))
INTERP_CHECK_FILES := $(sort $(wildcard dv/checkers/ag_interp_*.sv))
INTERP_CHECKERS := $(filter-out %_bind.sv,$(INTERP_CHECK_FILES)) \
	$(filter %_bind.sv,$(INTERP_CHECK_FILES))
INTERP_SOURCES := $(INTERP_RTL) $(INTERP_CHECKERS) dv/interp/tb_interp.sv
INTERP_CASES := sweep boundary dense sparse disable reset mixed

INTERP_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	--timescale 1ns/100ps --top-module tb_interp \
	--x-assign unique --x-initial unique +incdir+rtl/include

# Registers start from random values.
INTERP_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+23

.PHONY: interp-build interp-cases test-interp $(addprefix test-interp-,$(INTERP_CASES))

interp-build: $(INTERP_BIN)

interp-cases: $(addprefix test-interp-,$(INTERP_CASES))

test-interp:
	@dv/run_test.sh test-interp $(MAKE) --no-print-directory -k interp-cases

$(INTERP_BIN): $(INTERP_SOURCES) rtl/include/ag_defs.vh
	mkdir -p $(INTERP_OBJ)
	verilator $(INTERP_VFLAGS) --Mdir $(INTERP_OBJ) -o tb_interp $(INTERP_SOURCES)

$(INTERP_VECTORS)/%.stim: dv/interp/gen_vectors.py dv/agmodel/interp.py
	$(PYTHON) dv/interp/gen_vectors.py --out $(INTERP_VECTORS) $*

$(addprefix test-interp-,$(INTERP_CASES)): test-interp-%: $(INTERP_BIN) $(INTERP_VECTORS)/%.stim
	$(INTERP_BIN) $(INTERP_RUN_ARGS) +stim=$(INTERP_VECTORS)/$*.stim +expect=$(INTERP_VECTORS)/$*.exp

# RTL FORMAL AND SYNTHESIS
INTERP_FORMAL := $(BUILD)/interp/formal
INTERP_FORMAL_TASKS := prove_small prove_full cover
INTERP_SYN := $(BUILD)/interp/syn
INTERP_SYN_RESULTS := $(INTERP_SYN)/results/asap7/ag_interp/base
INTERP_WC_LIBS = $(shell $(MAKE) -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/interp/config.mk) print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES: //p')

.PHONY: formal-interp synth-interp

formal-interp:
	rm -rf $(INTERP_FORMAL)
	mkdir -p $(INTERP_FORMAL)
	cd formal/interp && for task in $(INTERP_FORMAL_TASKS); do \
		sby -f ag_interp.sby -d $(abspath $(INTERP_FORMAL))/$$task $$task || exit 1; \
	done

# Synthesis in the OpenROAD flow, then slow-corner timing of the netlist,
# which fails on negative slack.
synth-interp:
	@test -n "$(FLOW_HOME)" || { echo "synth-interp: FLOW_HOME is not set"; exit 1; }
	rm -rf $(INTERP_SYN)
	mkdir -p $(INTERP_SYN)
	$(MAKE) -C $(INTERP_SYN) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/interp/config.mk) synth
	WC_LIBS="$(INTERP_WC_LIBS)" NETLIST=$(INTERP_SYN_RESULTS)/1_2_yosys.v \
		SDC=syn/interp/constraint.sdc sta -no_init -exit syn/interp/timing.tcl \
		> $(INTERP_SYN)/timing.rpt; \
	status=$$?; cat $(INTERP_SYN)/timing.rpt; \
	grep -E "cells$$" $(INTERP_SYN)/reports/asap7/ag_interp/base/synth_stat.txt | tee $(INTERP_SYN)/cells.rpt; \
	exit $$status

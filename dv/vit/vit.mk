# Unit testbench, formal proof and synthesis of ag_vit. Included from the top Makefile.

BUILD ?= build
PYTHON ?= python3

VIT_DIR := $(BUILD)/vit
VIT_OBJ := $(VIT_DIR)/obj
VIT_BIN := $(VIT_OBJ)/tb_vit
VIT_VECTORS := $(VIT_DIR)/vectors
VIT_RTL := $(sort $(wildcard rtl/ag_vit*.v))
VIT_SOURCES := $(VIT_RTL) dv/checkers/ag_vit_chk.sv dv/checkers/ag_vit_bind.sv dv/vit/tb_vit.sv
VIT_CASES := clean noisy random extreme asymmetric junction ties wrap restart

VIT_VFLAGS := --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
	--timescale 1ns/100ps --top-module tb_vit \
	--x-assign unique --x-initial unique +incdir+rtl/include

# Registers start from random values.
VIT_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+11

.PHONY: vit-build vit-cases test-vit formal-vit synth-vit $(addprefix test-vit-,$(VIT_CASES))

vit-build: $(VIT_BIN)

vit-cases: $(addprefix test-vit-,$(VIT_CASES))

test-vit:
	@dv/run_test.sh test-vit $(MAKE) --no-print-directory vit-cases

$(VIT_BIN): $(VIT_SOURCES) rtl/include/ag_defs.vh
	mkdir -p $(VIT_OBJ)
	verilator $(VIT_VFLAGS) --Mdir $(VIT_OBJ) -o tb_vit $(VIT_SOURCES)

$(VIT_VECTORS)/%.stim: dv/vit/gen_vectors.py dv/agmodel/detector.py
	$(PYTHON) dv/vit/gen_vectors.py --out $(VIT_VECTORS) $*

$(addprefix test-vit-,$(VIT_CASES)): test-vit-%: $(VIT_BIN) $(VIT_VECTORS)/%.stim
	$(VIT_BIN) $(VIT_RUN_ARGS) +stim=$(VIT_VECTORS)/$*.stim +expect=$(VIT_VECTORS)/$*.exp

# FORMAL
# The tasks are independent and run in parallel under make -j.
VIT_FORMAL_TASKS := select spread order
VIT_FORMAL_DIR := $(abspath $(VIT_DIR))/formal

.PHONY: $(addprefix formal-vit-,$(VIT_FORMAL_TASKS))

formal-vit: $(addprefix formal-vit-,$(VIT_FORMAL_TASKS))

$(addprefix formal-vit-,$(VIT_FORMAL_TASKS)): formal-vit-%:
	rm -rf $(VIT_FORMAL_DIR)/$*
	mkdir -p $(VIT_FORMAL_DIR)
	cd formal/vit && sby -f ag_vit_acs.sby -d $(VIT_FORMAL_DIR)/$* $*

# SYNTHESIS
# Synthesis in the OpenROAD flow, then the slow-corner timing of the netlist.
VIT_SYN := $(VIT_DIR)/syn
VIT_WC_LIBS = $(shell $(MAKE) -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/vit/config.mk) print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES: //p')

synth-vit:
	mkdir -p $(VIT_SYN)
	$(MAKE) -C $(VIT_SYN) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/vit/config.mk) synth
	WC_LIBS="$(VIT_WC_LIBS)" NETLIST=$(VIT_SYN)/results/asap7/ag_vit/base/1_2_yosys.v \
		SDC=syn/vit/constraint.sdc sta -no_init -exit syn/vit/timing.tcl | tee $(VIT_SYN)/timing.rpt
	grep -E "cells$$" $(VIT_SYN)/reports/asap7/ag_vit/base/synth_stat.txt | tee $(VIT_SYN)/cells.rpt

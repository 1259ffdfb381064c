# Layout unit by unit and the gate-level runs, both outside CI. Included
# from the top Makefile.

PNR_CONFIG := $(CURDIR)/syn/pnr/config.mk
PNR_WORK := $(abspath $(BUILD)/pnr)
PNR_CORES ?= 4

# ag_eq is over 40,000 cells and is laid out as its four sub-modules. The
# bridge and the register file are separate runs. A name ending in _a is the
# variant A build of the unit.
PNR_UNITS := ag_cond ag_tr ag_tr_a ag_eq_fir ag_eq_line ag_eq_grad ag_eq_lms ag_lvl ag_vit \
	ag_out ag_out_a ag_regs ag_regs_a ag_apb_bridge ag_interp
PNR_SELECTED := $(if $(UNIT),$(UNIT),$(PNR_UNITS))

pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	WORK_HOME=$(PNR_WORK)/$(1) UNIT=$(1) NUM_CORES=$(PNR_CORES)
pnr_figures = $(PNR_WORK)/$(1)/reports/asap7/$(1)/base/pnr_figures.txt

.PHONY: pnr pnr-unit gate gate-netlist-s gate-netlist-a gate-x-s gate-x-a gate-e2e-s gate-e2e-a

# LAYOUT
# Every selected unit runs to the end, then the figures of all are printed.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@status=0; \
	for unit in $(PNR_SELECTED); do \
		$(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; \
	done; \
	for unit in $(PNR_SELECTED); do \
		file=$(PNR_WORK)/$$unit/reports/asap7/$$unit/base/pnr_figures.txt; \
		if [ -f $$file ]; then tail -n 1 $$file; else echo "$$unit: no figures"; fi; \
	done; \
	exit $$status

# The check runs after a failed flow as well, to name what is missing.
pnr-unit:
	mkdir -p $(PNR_WORK)/$(PNR_UNIT)
	rm -f $(call pnr_figures,$(PNR_UNIT))
	@$(call pnr_flow,$(PNR_UNIT)) finish > $(PNR_WORK)/$(PNR_UNIT)/flow.log 2>&1; \
	flow=$$?; \
	$(call pnr_flow,$(PNR_UNIT)) RUN_SCRIPT=$(CURDIR)/syn/pnr/check.tcl \
		RUN_LOG_NAME_STEM=pnr_check run > $(PNR_WORK)/$(PNR_UNIT)/check.log 2>&1; \
	check=$$?; \
	grep -E -A 20 '^(unit |pnr check)' $(PNR_WORK)/$(PNR_UNIT)/check.log; \
	if [ $$flow -ne 0 ]; then echo "pnr $(PNR_UNIT): flow failed, see $(PNR_WORK)/$(PNR_UNIT)/flow.log"; fi; \
	[ $$flow -eq 0 ] && [ $$check -eq 0 ]

# GATE LEVEL
# The netlists are those of make synth and make synth-a, simulated with the
# ASAP7 cell models. The top-level test runs without the bound checkers,
# which name RTL internals.
GATE_DIR := $(abspath $(BUILD)/gate)
GATE_JOBS ?= 3
GATE_TIMEOUT ?= 7200
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
# Verilator misorders the library's UDP flop models, whose clock and data
# reach the table through the delayed signals of $setuphold, and data then
# crosses two flops on one edge. The Verilator build reads plain models of
# the two flops that synthesis uses, and the library's are ignored.
GATE_VERILATOR_CELLS = dv/gate/ag_gate_dff.v dv/gate/ag_gate_dffq.v $(GATE_CELLS)
GATE_PLAIN_FLOPS = DFFHQx4_ASAP7_75t_R DFFASRHQNx1_ASAP7_75t_R
gate_unmodelled = $(filter-out $(GATE_PLAIN_FLOPS),$(shell awk '$$1 ~ /^(DFF|SDF|DHL|DLL|ICG)/ \
	{ print $$1 }' $(call gate_netlist,$(1)) | sort -u))
gate_netlist = $(SYN_WORK)/results/asap7/ag_prml_$(1)/base/1_2_yosys.v
GATE_TEST_s := e2e_directed
GATE_TEST_a := va_e2e_800
GATE_VARIANT_s := 0
GATE_VARIANT_a := 1
# Coverage is left out, since the netlist is not measured and its counters
# would sit in every cell. The C++ of a netlist (80 to 90 MB) is compiled
# without optimization to keep the build short, and the test still runs in
# under a minute.
GATE_VFLAGS = $(subst -j 0,-j $(GATE_JOBS),$(filter-out $(COV_FLAGS),$(TB_VFLAGS))) -Wno-PINNOTFOUND -Wno-MODDUP \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Every part runs, and the target fails if any part failed.
gate:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@status=0; \
	for variant in s a; do \
		$(MAKE) --no-print-directory gate-netlist-$$variant || status=1; \
		$(MAKE) --no-print-directory gate-x-$$variant || status=1; \
		$(MAKE) --no-print-directory gate-e2e-$$variant || status=1; \
	done; \
	cat $(GATE_DIR)/logs/*.result; \
	exit $$status

gate-netlist-s gate-netlist-a: gate-netlist-%: synth-flow-%

# Reset from X in Icarus
gate-x-s gate-x-a: gate-x-%:
	mkdir -p $(GATE_DIR)
	BUILD=$(GATE_DIR) dv/run_test.sh gate-x-$* sh -c 'iverilog -g2005 -I rtl/include -s ag_gate_reset_tb \
		-Pag_gate_reset_tb.VARIANT=$(GATE_VARIANT_$*) \
		-o $(GATE_DIR)/reset_$* dv/gate/ag_gate_reset_tb.v $(call gate_netlist,$*) $(GATE_CELLS) \
		&& vvp -n $(GATE_DIR)/reset_$* | tee $(GATE_DIR)/reset_$*.log \
		&& grep -q "^PASS gate reset" $(GATE_DIR)/reset_$*.log'

# One top-level test against the model in Verilator. A sequential cell
# without a plain model would race, so such a netlist is not built.
gate-e2e-s gate-e2e-a: gate-e2e-%:
	mkdir -p $(GATE_DIR)/obj_$*
	BUILD=$(GATE_DIR) dv/run_test.sh gate-cells-$* sh -c \
		'for cell in $(call gate_unmodelled,$*); do echo "no plain model of $$cell"; exit 1; done'
	BUILD=$(GATE_DIR) dv/run_test.sh gate-build-$* verilator $(GATE_VFLAGS) -GVARIANT=$(GATE_VARIANT_$*) \
		-Mdir $(GATE_DIR)/obj_$* -o ag_tb_gate $(call gate_netlist,$*) $(GATE_VERILATOR_CELLS) \
		$(TB_SOURCES) $(TB_DPI)
	BUILD=$(GATE_DIR) dv/run_test.sh gate-$(GATE_TEST_$*) timeout $(GATE_TIMEOUT) $(GATE_DIR)/obj_$*/ag_tb_gate \
		$(TB_RUN_ARGS) +TEST=$(GATE_TEST_$*) +SEED=$(TB_SEED_$(GATE_TEST_$*)) \
		+CHANNEL_DIR=$(GATE_DIR)/channels_$*

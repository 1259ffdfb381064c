SYN_CONFIG := $(CURDIR)/syn/top/config.mk
SYN_WORK := $(abspath $(BUILD)/syn)
SYN_VARIANTS := s a
syn_summary = $(SYN_WORK)/reports/asap7/ag_prml_$(1)/base/synth_summary.txt
syn_flow = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_WORK) \
	AG_VARIANT=$(1)

.PHONY: synth synth-a $(addprefix synth-flow-,$(SYN_VARIANTS)) \
	$(addprefix synth-report-,$(SYN_VARIANTS))

# SYNTHESIS AND SLOW-CORNER TIMING
synth: synth-report-s

synth-a: synth-report-a

$(addprefix synth-flow-,$(SYN_VARIANTS)): synth-flow-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYN_WORK)
	$(call syn_flow,$*) synth

# The summary is printed even when the report step fails on negative slack.
$(addprefix synth-report-,$(SYN_VARIANTS)): synth-report-%: synth-flow-%
	rm -f $(call syn_summary,$*)
	$(call syn_flow,$*) RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=synth_report run; \
	status=$$?; cat $(call syn_summary,$*); exit $$status

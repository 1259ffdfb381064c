SYN_CONFIG := $(CURDIR)/syn/top/config.mk
SYN_WORK := $(abspath $(BUILD)/syn)
SYN_SUMMARY := $(SYN_WORK)/reports/asap7/ag_prml_s/base/synth_summary.txt
SYN_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_WORK)

.PHONY: synth synth-flow synth-report

# SYNTHESIS AND SLOW-CORNER TIMING
synth: synth-report

synth-flow:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYN_WORK)
	$(SYN_FLOW) synth

# The summary is printed even when the report step fails on negative slack.
synth-report: synth-flow
	rm -f $(SYN_SUMMARY)
	$(SYN_FLOW) RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=synth_report run; \
	status=$$?; cat $(SYN_SUMMARY); exit $$status

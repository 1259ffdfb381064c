# Coverage of the shipped RTL. Included from the top Makefile after the test makefiles.

COV_DIR := $(BUILD)/cov
COV_DATA := $(COV_DIR)/data
COV_FLAGS := --coverage-line --coverage-user
COV_EXCLUSIONS := dv/coverage/exclusions.txt

# Every test binary is built with coverage, which costs little run time, so
# the data of make test is the data of make coverage. Each run writes its own
# file, named after its make target.
TB_VFLAGS += $(COV_FLAGS)
VIT_VFLAGS += $(COV_FLAGS)
INTERP_VFLAGS += $(COV_FLAGS)
# The run arguments become recursive so that $@ names the run.
COV_TB_ARGS := $(TB_RUN_ARGS)
COV_VIT_ARGS := $(VIT_RUN_ARGS)
COV_INTERP_ARGS := $(INTERP_RUN_ARGS)
TB_RUN_ARGS = $(COV_TB_ARGS) +verilator+coverage+file+$(COV_DATA)/$@.dat
VIT_RUN_ARGS = $(COV_VIT_ARGS) +verilator+coverage+file+$(COV_DATA)/$@.dat
INTERP_RUN_ARGS = $(COV_INTERP_ARGS) +verilator+coverage+file+$(COV_DATA)/$@.dat

# A binary built before this file changed may lack the coverage flags.
$(TB_BIN) $(TB_A_BIN) $(TB_FE_BIN) $(VIT_BIN) $(INTERP_BIN): dv/coverage/coverage.mk

# The simulator aborts at the end of a run if the folder is missing.
$(addprefix tb-run-,$(TB_TESTS) $(TB_VA_TESTS)) $(addprefix test-vit-,$(VIT_CASES)) \
	$(addprefix test-interp-,$(INTERP_CASES)) $(addprefix ber-job-,$(BER_IDS)) \
	$(addprefix ber-a-job-,$(BER_A_IDS)): | $(COV_DATA)

$(COV_DATA):
	mkdir -p $@

# Data of a run counts only if the run passed in this build folder, since a
# failed run leaves the file of an earlier one.
cov_runs = $(foreach run,$(2),$(COV_DATA)/$(1)$(run).dat=$(BUILD)/logs/$(3)$(if $(4),$(4),$(run)).result)

COV_GROUP_S := S rtl/ag_prml_s.f $(call cov_runs,tb-run-,$(filter-out fe_equal,$(TB_TESTS)),test-)
COV_GROUP_A := A rtl/ag_prml_a.f $(call cov_runs,tb-run-,$(TB_VA_TESTS),test-)
COV_GROUP_UNIT := unit - $(call cov_runs,test-vit-,$(VIT_CASES),test-,vit) \
	$(call cov_runs,test-interp-,$(INTERP_CASES),test-,interp)

.PHONY: coverage

# Merges and reports the data of the last make test.
coverage:
	@dv/run_test.sh coverage $(PYTHON) dv/coverage/ag_cov_report.py \
		--exclusions $(COV_EXCLUSIONS) --logs $(BUILD)/logs --out $(COV_DIR)/report.txt \
		--group $(COV_GROUP_S) --group $(COV_GROUP_A) --group $(COV_GROUP_UNIT)
	@cat $(BUILD)/logs/coverage.log

# Top-level testbench, variants S and A. Included from the top Makefile.

BUILD ?= build
PYTHON ?= python3

TB_DIR := $(BUILD)/tb
TB_OBJ := $(TB_DIR)/obj
TB_FE_OBJ := $(TB_DIR)/obj_fe
TB_BIN := $(TB_OBJ)/ag_tb
TB_FE_BIN := $(TB_FE_OBJ)/ag_tb_fe
TB_A_OBJ := $(TB_DIR)/obj_a
TB_A_BIN := $(TB_A_OBJ)/ag_tb_a
TB_RTL_F := rtl/ag_prml_s.f
TB_A_RTL_F := rtl/ag_prml_a.f
TB_RTL := $(filter rtl/%.v,$(shell cat $(TB_RTL_F))) $(wildcard rtl/include/*.vh)
TB_A_RTL := $(filter rtl/%.v,$(shell cat $(TB_A_RTL_F))) $(wildcard rtl/include/*.vh)
TB_TIMEOUT ?= 1200

TB_SOURCES := \
	dv/tb/ag_core_if.sv \
	dv/tb/ag_apb_if.sv \
	dv/tb/ag_axis_if.sv \
	dv/tb/ag_probe_if.sv \
	dv/tb/ag_tb_pkg.sv \
	dv/tb/ag_tb_top.sv
TB_HEADERS := $(wildcard dv/tb/*.svh) rtl/include/ag_defs.vh rtl/include/ag_regmap.vh
TB_DPI := dv/dpi/ag_py_bridge.c
TB_ALL_CHECKERS := $(sort $(wildcard dv/checkers/*.sv))
# The variant S build has no ag_interp, and Verilator rejects a bind whose
# target is missing, so the interpolator checker is left out.
TB_CHECKERS := $(filter-out dv/checkers/ag_interp_%,$(TB_ALL_CHECKERS))
TB_A_CHECKERS := $(TB_ALL_CHECKERS)

TB_PY_CFLAGS := $(shell python3-config --includes)
TB_PY_LDFLAGS := $(shell python3-config --ldflags --embed)

TB_VFLAGS := --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
	--timescale 1fs/1fs --top-module ag_tb_top \
	--x-assign unique --x-initial unique \
	+incdir+rtl/include +incdir+dv/tb \
	-CFLAGS "$(TB_PY_CFLAGS)" -LDFLAGS "$(TB_PY_LDFLAGS)"

# Every run starts registers from random values and uses fixed seeds.
TB_RUN_ARGS := +ROOT=$(CURDIR) +verilator+rand+reset+2 +verilator+seed+7

TB_TESTS := fe_equal e2e_directed e2e_random lock_1600 lock_1200 lock_800 lock_lost_sync slip \
	lock_random_start lock_random_start_1600 lock_asym lock_after_blank lock_cross_window \
	lock_cross_runner lock_d3 lock_slip_random lock_guard lock_slip_guard lock_time_guard \
	lock_slip_planned \
	lock_settle_lock \
	timing_rms latency backpressure commit blank asym reset apb_errors apb_reset_race regmap \
	adapt_asym adapt_commit adapt_restart target_saturation \
	status_counters status_snapshot status_quality status_reset \
	cov_slip cov_config cov_commit_groups cov_loop_gains

# Variant A tests run on their own binary.
TB_VA_TESTS := va_fe_equal va_dco_hold va_e2e_800 va_e2e_1200 va_e2e_1550 va_lane va_lock_800 va_lock_1200 \
	va_lock_1550 va_lock_lost_sync va_slip va_timing_rms va_blank va_commit va_reset \
	va_status_counters va_status_snapshot va_status_quality va_status_reset cov_va_slow \
	va_lock_random_start va_lock_random_start_1550 va_lock_asym va_lock_after_blank \
	va_lock_d3 va_lock_slip_wiped va_lock_guard va_lock_slip_guard va_lock_time_guard \
	va_lock_slip_planned va_lock_settle_lock va_regmap

.PHONY: tb-build tb-a-build tb-fe-build tb-lint test-top test-top-a ber ber-fixed ber-a \
	$(addprefix test-,$(TB_TESTS) $(TB_VA_TESTS))

tb-build: $(TB_BIN)

# Lint of the testbench alone, without the device.
tb-lint:
	verilator --lint-only -Wall --timing --timescale 1fs/1fs +define+AG_TB_NO_DUT \
		+incdir+rtl/include +incdir+dv/tb --top-module ag_tb_top dv/tb/ag_tb.vlt $(TB_SOURCES)
	slang --timescale 1fs/1fs -DAG_TB_NO_DUT -I rtl/include -I dv/tb --top ag_tb_top \
		$(TB_SOURCES)
	verible-verilog-lint $(wildcard dv/tb/*.sv dv/tb/*.svh)
	for f in $(wildcard dv/tb/*.sv dv/tb/*.svh); do verible-verilog-format --verify $$f || exit 1; done

tb-fe-build: $(TB_FE_BIN)

$(TB_BIN): $(TB_SOURCES) $(TB_HEADERS) $(TB_DPI) $(TB_CHECKERS) $(TB_RTL_F) $(TB_RTL)
	mkdir -p $(TB_OBJ)
	verilator $(TB_VFLAGS) -Mdir $(TB_OBJ) -o ag_tb \
		-f $(TB_RTL_F) $(TB_CHECKERS) $(TB_SOURCES) $(TB_DPI)

tb-a-build: $(TB_A_BIN)

$(TB_A_BIN): $(TB_SOURCES) $(TB_HEADERS) $(TB_DPI) $(TB_A_CHECKERS) $(TB_A_RTL_F) $(TB_A_RTL)
	mkdir -p $(TB_A_OBJ)
	verilator $(TB_VFLAGS) -GVARIANT=1 -Mdir $(TB_A_OBJ) -o ag_tb_a \
		-f $(TB_A_RTL_F) $(TB_A_CHECKERS) $(TB_SOURCES) $(TB_DPI)

# The front-end comparison needs no device.
$(TB_FE_BIN): $(TB_SOURCES) $(TB_HEADERS) $(TB_DPI)
	mkdir -p $(TB_FE_OBJ)
	verilator $(TB_VFLAGS) +define+AG_TB_NO_DUT -Mdir $(TB_FE_OBJ) -o ag_tb_fe \
		$(TB_SOURCES) $(TB_DPI)

# one run of the testbench: name, binary, seed
tb_run = dv/run_test.sh test-$(1) timeout $(TB_TIMEOUT) $(2) $(TB_RUN_ARGS) \
	+TEST=$(1) +SEED=$(3) +CHANNEL_DIR=$(TB_DIR)/channels/$(1)

TB_SEED_fe_equal := 11
TB_SEED_e2e_directed := 1
TB_SEED_e2e_random := 2
TB_SEED_lock_1600 := 3
TB_SEED_lock_1200 := 4
TB_SEED_lock_800 := 5
TB_SEED_timing_rms := 6
TB_SEED_latency := 7
TB_SEED_backpressure := 8
TB_SEED_commit := 9
TB_SEED_blank := 10
TB_SEED_asym := 12
TB_SEED_reset := 13
TB_SEED_apb_errors := 14
TB_SEED_apb_reset_race := 24
TB_SEED_regmap := 25
TB_SEED_slip := 15
TB_SEED_lock_lost_sync := 16
TB_SEED_lock_random_start := 17
TB_SEED_lock_random_start_1600 := 71
TB_SEED_lock_asym := 18
TB_SEED_lock_after_blank := 19
TB_SEED_lock_cross_window := 73
TB_SEED_lock_cross_runner := 77
TB_SEED_lock_d3 := 81
TB_SEED_lock_slip_random := 127
TB_SEED_lock_guard := 113
TB_SEED_lock_slip_guard := 131
TB_SEED_lock_time_guard := 139
TB_SEED_lock_slip_planned := 151
TB_SEED_lock_settle_lock := 163
TB_SEED_adapt_asym := 21
TB_SEED_adapt_commit := 22
TB_SEED_adapt_restart := 23
TB_SEED_target_saturation := 25
TB_SEED_status_counters := 31
TB_SEED_status_snapshot := 32
TB_SEED_status_quality := 33
TB_SEED_status_reset := 34
TB_SEED_cov_slip := 15
TB_SEED_cov_config := 61
TB_SEED_cov_commit_groups := 62
TB_SEED_cov_loop_gains := 64

TB_SEED_va_fe_equal := 41
TB_SEED_va_e2e_800 := 42
TB_SEED_va_e2e_1200 := 43
TB_SEED_va_e2e_1550 := 44
TB_SEED_va_lane := 45
TB_SEED_va_lock_800 := 46
TB_SEED_va_lock_1200 := 47
TB_SEED_va_lock_1550 := 48
TB_SEED_va_timing_rms := 49
TB_SEED_va_blank := 50
TB_SEED_va_commit := 51
TB_SEED_va_reset := 52
TB_SEED_va_dco_hold := 53
TB_SEED_va_slip := 54
TB_SEED_va_lock_lost_sync := 55
TB_SEED_va_status_counters := 56
TB_SEED_va_status_snapshot := 57
TB_SEED_va_status_quality := 58
TB_SEED_va_status_reset := 59
TB_SEED_cov_va_slow := 63
TB_SEED_va_lock_random_start := 56
TB_SEED_va_lock_random_start_1550 := 72
TB_SEED_va_lock_asym := 57
TB_SEED_va_lock_after_blank := 58
TB_SEED_va_lock_d3 := 85
TB_SEED_va_lock_slip_wiped := 90
TB_SEED_va_lock_guard := 97
TB_SEED_va_lock_slip_guard := 137
TB_SEED_va_lock_time_guard := 149
TB_SEED_va_lock_slip_planned := 157
TB_SEED_va_lock_settle_lock := 167
TB_SEED_va_regmap := 65

TB_JOBS ?= 2

.PHONY: $(addprefix tb-run-,$(TB_TESTS) $(TB_VA_TESTS))

# A build that fails leaves no binary, so its tests fail with a FAIL line.
tb-run-fe_equal:
	$(call tb_run,fe_equal,$(TB_FE_BIN),$(TB_SEED_fe_equal))

$(addprefix tb-run-,$(filter-out fe_equal,$(TB_TESTS))): tb-run-%:
	$(call tb_run,$*,$(TB_BIN),$(TB_SEED_$*))

$(addprefix tb-run-,$(TB_VA_TESTS)): tb-run-%:
	$(call tb_run,$*,$(TB_A_BIN),$(TB_SEED_$*))

$(addprefix test-,$(TB_VA_TESTS)): test-%:
	$(MAKE) --no-print-directory tb-a-build || true
	$(MAKE) --no-print-directory tb-run-$*

test-fe_equal:
	$(MAKE) --no-print-directory tb-fe-build || true
	$(MAKE) --no-print-directory tb-run-fe_equal

$(addprefix test-,$(filter-out fe_equal,$(TB_TESTS))): test-%:
	$(MAKE) --no-print-directory tb-build || true
	$(MAKE) --no-print-directory tb-run-$*

# Builds once, then runs every test in TB_JOBS parallel jobs, each to the
# end even after a failure.
test-top:
	$(MAKE) --no-print-directory tb-build || true
	$(MAKE) --no-print-directory tb-fe-build || true
	$(MAKE) --no-print-directory -k -j $(TB_JOBS) $(addprefix tb-run-,$(TB_TESTS))

test-top-a:
	$(MAKE) --no-print-directory tb-a-build || true
	$(MAKE) --no-print-directory -k -j $(TB_JOBS) $(addprefix tb-run-,$(TB_VA_TESTS))

# BER over a million bits in parallel jobs of BER_BITS each, then one
# verdict against the floating-point twin on the same channels. ber starts
# from the reset coefficients and ideal levels with both loops adapting.
# ber-fixed commits the MMSE set with both loops off.
BER_JOBS ?= 4
BER_BITS ?= 250000
BER_MODE ?= adapt
BER_DIR = $(BUILD)/ber_$(BER_MODE)
BER_IDS := $(shell seq 1 $(BER_JOBS))
BER_RESULT_adapt := ber
BER_RESULT_fixed := ber-fixed
BER_ARGS_adapt := +BER_START=reset +BER_ADAPT=362
BER_ARGS_fixed := +BER_START=mmse +BER_ADAPT=062

.PHONY: ber-mode ber-jobs $(addprefix ber-job-,$(BER_IDS))

ber:
	$(MAKE) --no-print-directory ber-mode BER_MODE=adapt

ber-fixed:
	$(MAKE) --no-print-directory ber-mode BER_MODE=fixed

ber-mode:
	$(MAKE) --no-print-directory tb-build
	rm -rf $(BER_DIR) && mkdir -p $(BER_DIR)
	$(MAKE) --no-print-directory -j $(BER_JOBS) -k ber-jobs || true
	dv/run_test.sh $(BER_RESULT_$(BER_MODE)) $(PYTHON) dv/tb/ag_ber_verdict.py $(BER_DIR) \
		$(BER_JOBS) $(BER_MODE)

ber-jobs: $(addprefix ber-job-,$(BER_IDS))

$(addprefix ber-job-,$(BER_IDS)): ber-job-%:
	mkdir -p $(BER_DIR)
	timeout 7200 $(TB_BIN) $(TB_RUN_ARGS) +TEST=ber +SEED=$$((100 + $*)) \
		+CHANNEL_DIR=$(BER_DIR)/channels$* +BER_BITS=$(BER_BITS) $(BER_ARGS_$(BER_MODE)) \
		+BER_OUT=$(BER_DIR)/job$*.txt > $(BER_DIR)/job$*.log 2>&1

# BER of variant A at one channel rate, in parallel jobs as for ber. Every
# beat is also compared with the bit-exact model. ber-a runs at the top
# rate, ber-a-800 and ber-a-1200 at the lower rates.
BER_A_JOBS ?= 4
BER_A_BITS ?= 250000
BER_A_RATE ?= 1550
BER_A_NAME = $(if $(filter 1550,$(BER_A_RATE)),ber-a,ber-a-$(BER_A_RATE))
BER_A_DIR = $(BUILD)/$(BER_A_NAME)
BER_A_IDS := $(shell seq 1 $(BER_A_JOBS))

.PHONY: ber-a-800 ber-a-1200 ber-a-jobs $(addprefix ber-a-job-,$(BER_A_IDS))

ber-a:
	$(MAKE) --no-print-directory tb-a-build
	rm -rf $(BER_A_DIR) && mkdir -p $(BER_A_DIR)
	$(MAKE) --no-print-directory -j $(BER_A_JOBS) -k ber-a-jobs || true
	dv/run_test.sh $(BER_A_NAME) $(PYTHON) dv/tb/ag_ber_verdict.py $(BER_A_DIR) $(BER_A_JOBS) a

ber-a-800 ber-a-1200: ber-a-%:
	$(MAKE) --no-print-directory ber-a BER_A_RATE=$*

ber-a-jobs: $(addprefix ber-a-job-,$(BER_A_IDS))

$(addprefix ber-a-job-,$(BER_A_IDS)): ber-a-job-%:
	mkdir -p $(BER_A_DIR)
	timeout 7200 $(TB_A_BIN) $(TB_RUN_ARGS) +TEST=va_ber +SEED=$$((200 + $*)) \
		+CHANNEL_DIR=$(BER_A_DIR)/channels$* +BER_BITS=$(BER_A_BITS) +BER_RATE=$(BER_A_RATE) \
		+BER_OUT=$(BER_A_DIR)/job$*.txt > $(BER_A_DIR)/job$*.log 2>&1

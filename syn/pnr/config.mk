SYN_PNR_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_ROOT := $(abspath $(SYN_PNR_DIR)/../..)

# One unit per run, chosen by the caller
UNIT ?= ag_vit

# A unit name ending in _a is the variant A build of a unit that has a
# VARIANT parameter (ag_tr, ag_regs, ag_out). The plain name builds variant S.
UNIT_VARIANT_A = $(filter %_a,$(UNIT))

export PLATFORM = asap7
export DESIGN_NAME = $(if $(UNIT_VARIANT_A),$(UNIT:_a=),$(UNIT))
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_TOP_PARAMS = $(if $(UNIT_VARIANT_A),VARIANT 1)

# SOURCES
# The variant A list holds every unit, and the front end elaborates only the
# hierarchy below DESIGN_NAME.
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(filter %.v,$(shell cat $(REPO_ROOT)/rtl/ag_prml_a.f)))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/include
export SDC_FILE = $(SYN_PNR_DIR)/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_OPERATIONS_ARGS = -booth -extra-map $(FLOW_HOME)/platforms/common/lcu_kogge_stone.v

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export HOLD_SLACK_MARGIN ?= 20

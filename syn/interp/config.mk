SYN_INTERP_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_ROOT := $(abspath $(SYN_INTERP_DIR)/../..)

export PLATFORM = asap7
export DESIGN_NAME = ag_interp
export DESIGN_NICKNAME = ag_interp

export VERILOG_FILES = $(sort $(wildcard $(REPO_ROOT)/rtl/ag_interp*.v))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/include
export SDC_FILE = $(SYN_INTERP_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

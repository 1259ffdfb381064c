SYN_TOP_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_ROOT := $(abspath $(SYN_TOP_DIR)/../..)

# Variant S unless the caller sets AG_VARIANT = a
AG_VARIANT ?= s
AG_VARIANT_A = $(filter a,$(AG_VARIANT))

export PLATFORM = asap7
export DESIGN_NAME = ag_prml_top
export DESIGN_NICKNAME = ag_prml_$(AG_VARIANT)

# SOURCES
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(filter %.v,$(shell cat $(REPO_ROOT)/rtl/ag_prml_$(AG_VARIANT).f)))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/include
export VERILOG_TOP_PARAMS = VARIANT $(if $(AG_VARIANT_A),1,0)
export SDC_FILE = $(SYN_TOP_DIR)/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Booth multipliers take about a tenth off the equalizer and the detector.
# The flow's own adder map is named again because this list replaces it.
export SYNTH_OPERATIONS_ARGS = -booth -extra-map $(FLOW_HOME)/platforms/common/lcu_kogge_stone.v

# Units keep their own hierarchy so that cells and paths can be reported per
# unit, and nothing below a unit is kept. The slang front end names each
# module after its instance.
UNITS = apb_bridge regs cond tr eq lvl vit out
export SYNTH_KEEP_MODULES = $(foreach unit,$(UNITS),ag_$(unit)$$ag_prml_top.u_$(unit)) \
	$(if $(AG_VARIANT_A),ag_interp$$ag_prml_top.g_variant_a.u_interp)

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

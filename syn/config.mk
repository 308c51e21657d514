# One flow config for every unit run; DESIGN_NAME, SYN_LANES and SYN_VARIANT come from the environment
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)_$(SYN_VARIANT)_$(SYN_LANES)
export SYN_ROOT := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export VERILOG_FILES = $(addprefix $(SYN_ROOT)../,$(shell cat $(SYN_ROOT)../rtl/stg_pam4rx_$(SYN_VARIANT).f))
export SDC_FILE = $(SYN_ROOT)constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0
export VERILOG_TOP_PARAMS = $(SYN_PARAMS)
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

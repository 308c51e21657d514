# One flow config for the unit and full-size runs; DESIGN_NAME, SYN_LANES and SYN_VARIANT come from the environment
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)_$(SYN_VARIANT)_$(SYN_LANES)
export SYN_ROOT := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# The histogram RAM is mapped onto a register file macro by the wrapper in syn, and units
# with interface ports are synthesized through their flat-port views in syn/units. The
# slicer and the decode unit use the views of the equivalence runs in dv/formal.
export SYN_SOURCES = $(addprefix $(SYN_ROOT)../,$(shell sed 's,^rtl/common/stg_ram_1r1w.sv,syn/stg_ram_1r1w.sv,' $(SYN_ROOT)../rtl/stg_pam4rx_$(SYN_VARIANT).f)) \
	$(wildcard $(SYN_ROOT)units/*.sv) $(SYN_ROOT)../dv/formal/stg_slicer_flat.sv \
	$(SYN_ROOT)../dv/formal/stg_decode_flat.sv
export SYN_MACRO_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
export ADDITIONAL_LIBS = $(SYN_MACRO_LIBS)
export ADDITIONAL_LEFS = $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_128x64.lef

# A full-size run reads the netlist that syn/synth_elab.tcl elaborated with slang. Its
# parameters are applied, and the Yosys reader keeps its module names, which slang would
# extend with instance paths.
ifdef SYN_ELABORATED
export VERILOG_FILES = $(SYN_ELABORATED)
export SYNTH_KEEP_MODULES = $(SYN_KEEP_MODULES)
export SYNTH_HDL_FRONTEND =
else
export VERILOG_FILES = $(SYN_SOURCES)
export VERILOG_TOP_PARAMS = $(SYN_PARAMS)
export SYNTH_HDL_FRONTEND = slang
endif

export SDC_FILE = $(SYN_ROOT)constraint.sdc
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# A unit with more port bits than the perimeter at this utilization can hold gets a square
# die from syn/pnr.sh instead
ifdef PNR_DIE_AREA
export DIE_AREA = $(PNR_DIE_AREA)
export CORE_AREA = $(PNR_CORE_AREA)
else
export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The MLSE delay line (4,609 port bits, 18 percent cells) and the LR FFE window (17 percent)
# have dies set by their pins, so their clock trees span far, and routing moved the hold of
# their input registers by up to 7 ps past the repair. Their hold repair works to a margin
# of 20 ps for that.
ifneq ($(filter $(DESIGN_NAME)_$(SYN_VARIANT),stg_mlse_line_lr stg_ffe_window_layout_lr),)
export HOLD_SLACK_MARGIN = 20
endif

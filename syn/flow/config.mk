# Stock-flow synthesis of one unit of the design on ASAP7 (DESIGN_NAME names the unit)
export PLATFORM = asap7

export DESIGN_NAME ?= ldg_top

SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# A smaller antenna count keeps a lane unit's synthesis short (syn/lane/run.sh)
LANE_ANTENNAS ?=
ifneq ($(LANE_ANTENNAS),)
export VERILOG_TOP_PARAMS = CFG '{8,16,$(LANE_ANTENNAS),16,288,17,8,256,160,4}
export DESIGN_NICKNAME ?= $(DESIGN_NAME)_$(LANE_ANTENNAS)
else
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
endif

# Without the macro models' list the macros stay black boxes, bound to their liberty views
SYN_FILE_LIST ?= $(SYN_ROOT)/rtl/ldg.f
export VERILOG_FILES = $(addprefix $(SYN_ROOT)/,$(filter %.sv,$(shell cat $(SYN_FILE_LIST))))
export SDC_FILE = $(SYN_ROOT)/syn/constraint.sdc

SYN_MACROS := $(filter-out ldg_%,$(basename $(notdir $(shell cat $(SYN_ROOT)/rtl/macros.f))))
export ADDITIONAL_LEFS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = $(SYN_ROOT)/syn/canonicalize.tcl
# canonicalize.tcl checks the RAM arrays; this bound only admits the reciprocal table ROMs
export SYNTH_MEMORY_MAX_BITS = 65536

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# One lane at 64 antennas through the stock flow on ASAP7 (DESIGN_NAME may name a lane unit instead)
export PLATFORM = asap7

export DESIGN_NAME ?= ldg_lane

# A smaller antenna count keeps unit synthesis short. Every stage keeps its logic depth, except
# that the last tree stage of ldg_lane_dot needs 64 antennas to carry real data.
LANE_ANTENNAS ?=
ifneq ($(LANE_ANTENNAS),)
export VERILOG_TOP_PARAMS = CFG '{8,16,$(LANE_ANTENNAS),16,288,17,8,256,160,4}
export DESIGN_NICKNAME ?= $(DESIGN_NAME)_$(LANE_ANTENNAS)
else
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
endif

LANE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
LANE_FILE_LIST ?= $(LANE_ROOT)/rtl/lane.f

export VERILOG_FILES = $(foreach file,$(shell cat $(LANE_FILE_LIST)),$(if $(filter /%,$(file)),$(file),$(LANE_ROOT)/$(file)))
export SDC_FILE = $(LANE_ROOT)/syn/lane/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# The lane's stores are timed as registers here; their macros are placed in the routed build
export SYNTH_MOCK_LARGE_MEMORIES = 1

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

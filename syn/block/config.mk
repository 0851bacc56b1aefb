export TJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = $(TJ_BLOCK)
export DESIGN_NICKNAME = $(TJ_BLOCK)

# SOURCES
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# loops over every memory of 32 clusters go past slang's default unroll limit
export SYNTH_SLANG_ARGS = --unroll-limit=100000
export SYNTH_HIERARCHICAL ?= 1
# The loader's type map lookups become constant ROMs of up to 2,048 x 4 bits.
# They have no write port and map to gates, so the RAM size check allows them.
export SYNTH_MEMORY_MAX_BITS = 8192
# The macro's simulation model gives slang its ports, and the flow keeps the
# macro itself as a black box because its Liberty view is in ADDITIONAL_LIBS.
export VERILOG_FILES = $(shell bash $(TJ_ROOT)/syn/block/files.sh $(TJ_FILES)) \
                       $(addprefix $(TJ_ROOT)/,$(TJ_SHELL)) \
                       $(TJ_ROOT)/dv/model/fakeram7_256x32.sv
export VERILOG_TOP_PARAMS = $(TJ_PARAMS)
export SDC_FILE = $(TJ_ROOT)/syn/block/constraint.sdc

# MACROS
# RAMs over 4,096 bits map to the platform's macros through tj_ram_1p
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export MACRO_PLACE_HALO = 2 2
# the fakeram macros have no layout of their own
export GDS_ALLOW_EMPTY = fake.*
# A block that will be placed as a macro routes only up to M5 inside its own
# M4/M5 ring, so the parent can run its M6 straps over it and connect there.
ifeq ($(TJ_AS_MACRO),1)
export MAX_ROUTING_LAYER = M5
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
endif

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(subst _WC.lib,_BC.lib,$(ADDITIONAL_LIBS))
export ADDER_MAP_FILE :=

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# TIMING REPAIR
export PRE_CTS_TCL = $(TJ_ROOT)/syn/block/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(TJ_ROOT)/syn/block/hold_buffers.tcl

# REPORTS
# routing and setup and hold at each corner, read by syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(TJ_ROOT)/syn/block/final.tcl

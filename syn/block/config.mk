export TJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = $(TJ_BLOCK)
export DESIGN_NICKNAME = $(TJ_BLOCK)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export VERILOG_FILES = $(shell bash $(TJ_ROOT)/syn/block/files.sh $(TJ_FILES))
export VERILOG_TOP_PARAMS = $(TJ_PARAMS)
export SDC_FILE = $(TJ_ROOT)/syn/block/constraint.sdc

# RAMs over 4,096 bits map to the platform's macros through tj_ram_1p
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib

export CORNER = WC
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60

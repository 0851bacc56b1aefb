export TJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = tj_bira_syn
export DESIGN_NICKNAME = tj_bira

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_FILES = $(TJ_ROOT)/rtl/tj_pkg.sv \
                       $(TJ_ROOT)/rtl/tj_bira_if.sv \
                       $(TJ_ROOT)/rtl/tj_bira_stage1.sv \
                       $(TJ_ROOT)/rtl/tj_bira_sub.sv \
                       $(TJ_ROOT)/rtl/tj_bira_pick.sv \
                       $(TJ_ROOT)/rtl/tj_bira.sv \
                       $(TJ_ROOT)/syn/bira/tj_bira_syn.sv
export SDC_FILE = $(TJ_ROOT)/syn/bira/constraint.sdc

export CORNER = WC
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60

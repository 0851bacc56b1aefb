export TJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = tj_sched_syn
export DESIGN_NICKNAME = tj_sched

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_SLANG_ARGS = --unroll-limit=100000
export VERILOG_FILES = $(TJ_ROOT)/rtl/tj_pkg.sv \
                       $(TJ_ROOT)/rtl/tj_prog_if.sv \
                       $(TJ_ROOT)/rtl/tj_launch_if.sv \
                       $(TJ_ROOT)/rtl/tj_sched_if.sv \
                       $(TJ_ROOT)/rtl/tj_sched_cmp.sv \
                       $(TJ_ROOT)/rtl/tj_sched_time.sv \
                       $(TJ_ROOT)/rtl/tj_sched_scan.sv \
                       $(TJ_ROOT)/rtl/tj_sched_form.sv \
                       $(TJ_ROOT)/rtl/tj_sched_power.sv \
                       $(TJ_ROOT)/rtl/tj_sched_pending.sv \
                       $(TJ_ROOT)/rtl/tj_sched_result.sv \
                       $(TJ_ROOT)/rtl/tj_sched.sv \
                       $(TJ_ROOT)/syn/sched/tj_sched_syn.sv
export SDC_FILE = $(TJ_ROOT)/syn/sched/constraint.sdc

export CORNER = WC
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60

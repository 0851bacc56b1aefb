#!/usr/bin/env bash
# Usage: run.sh BLOCK FILE_LIST 'PARAM VALUE ...' WORK_DIR
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
block=$1
files=$2
params=$3
work=$(mkdir -p "$4" && cd "$4" && pwd)
export TMPDIR=/tmp TJ_BLOCK=$block TJ_FILES=$files TJ_PARAMS=$params

# synthesis with the stock flow, then OpenSTA at the slow corner before placement
MAKEFLAGS= MFLAGS= make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-$(nproc)}" synth

netlist="$work/results/asap7/$block/base/1_2_yosys.v"
# the whole block's count: the first row of the hierarchy table, or the
# module's own count when the block has no submodules
awk '/=== design hierarchy ===/ { in_table = 1 }
     in_table && !found && /^ +[0-9]+ +[0-9.E+]+ +[A-Za-z_]/ { cells = $1; area = $2; found = 1 }
     !in_table && /^ +[0-9]+ +[0-9.E+]+ cells$/ { cells = $1; area = $2 }
     END { print "cells " cells " area " area }' \
  "$work/reports/asap7/$block/base/synth_stat.txt" | tee "$work/summary.txt"
# The ASAP7 SIMPLE library raises warning 1212 on every output-port timing group.
TJ_STAGE=synth NETLIST="$netlist" SDC="$here/constraint.sdc" sta -no_init -exit "$here/sta.tcl" 2>&1 |
  grep -v "Warning 1212" > "$work/sta.log"
grep -E "^(tns|wns|worst slack)" "$work/sta.log" | tee -a "$work/summary.txt"

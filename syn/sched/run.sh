#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
work=$(mkdir -p "${1:-$here/../../build/syn/sched}" && cd "${1:-$here/../../build/syn/sched}" && pwd)
export TMPDIR=/tmp

# synthesis with the stock flow, then OpenSTA on the WC libraries
MAKEFLAGS= MFLAGS= make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-$(nproc)}" synth

awk '/^ +[0-9]+ +[0-9.E+]+ +cells$/ { cells = $1; area = $2 } END { print "cells " cells " area " area }' \
  "$work/reports/asap7/tj_sched/base/synth_stat.txt" | tee "$work/summary.txt"
# The ASAP7 SIMPLE library raises warning 1212 on every output-port timing group.
NETLIST="$work/results/asap7/tj_sched/base/1_2_yosys.v" SDC="$here/constraint.sdc" \
  sta -no_init -exit "$here/sta.tcl" 2>&1 | grep -v "Warning 1212" > "$work/sta.log"
grep -E "^(tns|wns|worst slack)" "$work/sta.log" | tee -a "$work/summary.txt"

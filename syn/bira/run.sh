#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
work=$(mkdir -p "${1:-$here/../../build/syn/bira}" && cd "${1:-$here/../../build/syn/bira}" && pwd)
export TMPDIR=/tmp

# synthesis with the stock flow, then OpenSTA on the WC libraries
MAKEFLAGS= MFLAGS= make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$work" NUM_CORES="$(nproc)" synth

# The ASAP7 SIMPLE library raises warning 1212 on every output-port timing group, so it is filtered
# out of the report.
NETLIST="$work/results/asap7/tj_bira/base/1_2_yosys.v" SDC="$here/constraint.sdc" \
  sta -no_init -exit "$here/sta.tcl" 2>&1 | grep -v "Warning 1212" | tee "$work/sta.log"

#!/usr/bin/env bash
# Usage: pnr.sh BLOCK FILE_LIST 'PARAM VALUE ...' WORK_DIR
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
block=$1
files=$2
params=$3
work=$(mkdir -p "$4" && cd "$4" && pwd)
export TMPDIR=/tmp TJ_BLOCK=$block TJ_FILES=$files TJ_PARAMS=$params

# the stock flow from synthesis to the final reports and the abstract, with its log kept beside the results
# The flow's make runs serially even under make -j, because it writes some SDC files as side effects
# of other steps and a parallel make looks for them before they exist.
start=$(date +%s)
commit=$(git -C "$here" describe --always --dirty)
MAKEFLAGS= MFLAGS= make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$work" \
  NUM_CORES="${NUM_CORES:-4}" finish generate_abstract > "$work/flow.log" 2>&1 || {
  tail -n 30 "$work/flow.log"
  echo "pnr $block: flow failed, see $work/flow.log"
  exit 1
}

# Each corner's view keeps its own library name, because OpenSTA takes a second
# library of the same name as the first one.
results="$work/results/asap7/$block/base"
for corner in WC BC; do
  sed -i "1s/^library ($block) {/library (${block}_$corner) {/" "$results/${block}_$corner.lib"
done
echo "pnr $block: $(( ($(date +%s) - start) / 60 )) min, commit $commit" | tee "$work/summary.txt"

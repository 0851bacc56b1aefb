#!/usr/bin/env bash
# Usage: same.sh OLD TOP LIST PARAMS OUT. Fails unless TOP synthesizes to the same generic netlist at commit OLD as in this tree.
set -euo pipefail
shopt -s inherit_errexit
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
old=$1
top=$2
list=$3
params=$4
out=$(mkdir -p "$5" && cd "$5" && pwd)
platform=${PLATFORM_DIR:-${FLOW_HOME:?set FLOW_HOME to the OpenROAD flow}/platforms/asap7}

# A worktree of the old commit, read with the files and parameters of this tree's layout line
tree=$out/tree
rm -rf "$tree"
git -C "$root" worktree prune
git -C "$root" worktree add --detach "$tree" "$old" > /dev/null
trap 'git -C "$root" worktree remove --force "$tree"' EXIT

# This tree's flow configuration, with the sources taken from tree $1
flow_var() {
  make -s --no-print-directory -f "$here/print.mk" TJ_ROOT="$1" TJ_BLOCK="$top" TJ_FILES="$list" \
    TJ_PARAMS="$params" PLATFORM_DIR="$platform" "print-$2"
}

# The slang arguments the flow builds from the configuration, after its own fixed options. Every
# value is read into a variable first, so that a failed read stops the script.
slang_args() {
  local base=$1 design dirs defines files top_params libs boxes extra lib name dir
  design=$(flow_var "$base" DESIGN_NAME)
  dirs=$(flow_var "$base" VERILOG_INCLUDE_DIRS)
  defines=$(flow_var "$base" VERILOG_DEFINES)
  files=$(flow_var "$base" VERILOG_FILES)
  top_params=$(flow_var "$base" VERILOG_TOP_PARAMS)
  libs=$(flow_var "$base" ADDITIONAL_LIBS)
  boxes=$(flow_var "$base" SYNTH_BLACKBOXES)
  extra=$(flow_var "$base" SYNTH_SLANG_ARGS)

  echo "-D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $design"
  for dir in $dirs; do
    echo "-I$dir"
  done
  echo "$defines"
  echo "$files"
  set -- $top_params
  while [ $# -gt 0 ]; do
    echo "-G $1=$2"
    shift 2
  done
  for lib in $libs; do
    [ -f "$lib" ] || { echo "same.sh: no Liberty file $lib" >&2; return 1; }
    for name in $(sed -n 's/^[[:space:]]*cell[[:space:]]*([[:space:]]*"\{0,1\}\([^")[:space:]]*\)"\{0,1\}[[:space:]]*).*/\1/p' "$lib"); do
      echo "--blackboxed-module $name"
    done
  done
  for name in $boxes; do
    echo "--blackboxed-module $name"
  done
  echo "$extra"
}

netlist() {
  local base=$1 name=$2
  local args
  args=$(slang_args "$base" | tr '\n' ' ')
  echo "read_slang $args" > "$out/$name.args"
  (cd "$base" && yosys -q -l "$out/$name.log" -p "read_slang $args; setattr -unset init; \
    synth -flatten -top $top; opt_clean -purge; write_verilog -noattr $out/$name.v")
}

netlist "$tree" old
netlist "$root" new
if cmp -s "$out/old.v" "$out/new.v"; then
  echo "same logic as $old: $top"
else
  echo "logic differs from $old: $top"
  exit 1
fi

#!/usr/bin/env bash
# Usage: same.sh OLD TOP LIST PARAMS OUT. Fails unless TOP synthesizes to the same generic netlist at commit OLD as in this tree.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
old=$1
top=$2
list=$3
params=$4
out=$(mkdir -p "$5" && cd "$5" && pwd)

# A worktree of the old commit, read with the files and parameters of this tree's layout line
tree=$out/tree
rm -rf "$tree"
git -C "$root" worktree prune
git -C "$root" worktree add --detach "$tree" "$old" > /dev/null

gargs=""
set -- $params
while [ $# -gt 0 ]; do
  gargs="$gargs -G $1=$2"
  shift 2
done

netlist() {
  local base=$1 name=$2
  local files
  files=$(bash "$base/syn/block/files.sh" "$list" | tr '\n' ' ')
  (cd "$base" && yosys -q -l "$out/$name.log" -p "read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs \
    --ignore-assertions --top $top $files $gargs $root/dv/model/fakeram7_256x32.sv \
    --blackboxed-module fakeram7_256x32 --unroll-limit=100000; setattr -unset init; \
    synth -flatten -top $top; opt_clean -purge; write_verilog -noattr $out/$name.v")
}

netlist "$tree" old
netlist "$root" new
git -C "$root" worktree remove --force "$tree"
if cmp -s "$out/old.v" "$out/new.v"; then
  echo "same logic as $old: $top"
else
  echo "logic differs from $old: $top"
  exit 1
fi

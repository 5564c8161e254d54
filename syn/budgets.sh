#!/usr/bin/env bash
# Port budget check of the 16-port fabric
set -uo pipefail

out=${1:?usage: syn/budgets.sh OUTDIR UNIT...}
shift
top=msf_fabric_cell_16
here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
limit=${BUDGET_MEM_KB:-9000000}
mkdir -p "$out"
out=$(cd "$out" && pwd)
cd "$root"

# Check the tools and the table
for tool in yosys python3; do
  command -v $tool >/dev/null || { echo "budgets: $tool not found"; exit 1; }
done
[ -r syn/budgets.tsv ] || { echo "budgets: syn/budgets.tsv not readable"; exit 1; }
[ $# -gt 0 ] || { echo "budgets: no units given"; exit 1; }

# Classify every port of every unit as layout reads it
echo "budgets: classifying the ports of $# units"
if ! bash syn/outputs.sh "$out/units" "$@" > "$out/units.log" 2>&1; then
  echo "budgets: port classification failed (see $out/units.log)"
  grep "failed\|not read" "$out/units.log"
  exit 1
fi

# Elaborate the fabric with every unit as a black box
# Each instance keeps its own module, so a black box has exactly the port
# widths of its instance. Yosys is capped at BUDGET_MEM_KB of address space,
# because the elaboration of the whole fabric peaks near 6 GB.
macro_reads=""
for model in $(grep "/fake" rtl/macros.f); do
  macro_reads+="read_liberty -lib $platform/lib/NLDM/$(basename "$model" .sv).lib; "
done
boxes=""
for unit in "$@"; do
  boxes+=" $unit\$*"
done
echo "budgets: elaborating $top with the units as black boxes"
rm -f "$out/fabric.json"
if ! (ulimit -v "$limit" && yosys -q -l "$out/fabric.log" -p "
  $macro_reads
  read_slang -D SYNTHESIS -D MSF_RAM_MACROS -f rtl/fabric_cell.f rtl/top/$top.sv --top $top \
    --keep-hierarchy --ignore-assertions;
  blackbox $boxes;
  hierarchy -top $top;
  proc;
  flatten;
  opt_clean;
  write_json $out/fabric.json") > /dev/null; then
  echo "budgets: elaboration failed (see $out/fabric.log)"
  exit 1
fi

# Check every path between units against the table
echo "budgets: checking the connections"
python3 "$here/budgets.py" syn/budgets.tsv "$out/units/ports.tsv" "$out/fabric.json" "$top" "$@" \
  | tee "$out/report.txt"
status=${PIPESTATUS[0]}
rm -f "$out/fabric.json"
exit "$status"

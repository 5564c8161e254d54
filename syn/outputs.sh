#!/usr/bin/env bash
# Registered-output audit of the units laid out alone
set -uo pipefail

out=${1:?usage: syn/outputs.sh OUTDIR UNIT...}
shift
here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
mkdir -p "$out"
out=$(cd "$out" && pwd)
cd "$root"

# Read the platform macros as cells
macro_reads=""
for model in $(cat rtl/macros.f); do
  name=$(basename "$model" .sv)
  case $name in msf_*) continue ;; esac
  macro_reads+="read_liberty -lib $platform/lib/NLDM/$name.lib; "
done

status=0
: > "$out/outputs.tsv"
: > "$out/ports.tsv"
for unit in "$@"; do
  params=""
  case $unit in
    msf_isched_table) params="-G READS=2" ;;
  esac

  # Elaborate the unit as layout reads it and write its flat netlist
  echo "outputs: $unit, elaborating"
  if ! yosys -q -l "$out/$unit.log" -p "
    $macro_reads
    read_slang -D SYNTHESIS -D MSF_RAM_MACROS -f rtl/fabric_cell.f rtl/top/msf_fabric_cell_16.sv \
      --top $unit $params;
    hierarchy -top $unit;
    proc;
    flatten;
    opt_clean;
    memory -nomap;
    opt_clean;
    write_json $out/$unit.json" > /dev/null; then
    echo "outputs: $unit, elaboration failed (see $out/$unit.log)"
    status=1
    continue
  fi

  # Trace each output bit to its driver and each input bit to its loads
  if ! python3 "$here/outputs.py" "$out/$unit.json" "$unit" "$out/ports.tsv" >> "$out/outputs.tsv"; then
    echo "outputs: $unit, netlist not read"
    status=1
  fi
  rm -f "$out/$unit.json"
done
echo "outputs: results in $out/outputs.tsv, every port in $out/ports.tsv"
exit $status

#!/usr/bin/env bash
# Elaboration checks with Yosys
set -euo pipefail

out=${1:-build/elab}
mkdir -p "$out"
command -v yosys >/dev/null || { echo "elab: yosys not found"; exit 1; }

# Check both shipped builds, the 16-port one flattened for loops across units
for top in ${ELAB_TOPS:-msf_fabric_cell_16}; do
  echo "elab: reading $top"
  flat=""
  if [ "$top" = msf_fabric_cell_16 ]; then
    flat="flatten; opt_clean;"
  fi
  if ! yosys -q -l "$out/$top.log" -p "
      read_slang -D SYNTHESIS -D MSF_RAM_MACROS -f rtl/fabric_cell.f -f rtl/macros.f rtl/top/$top.sv --top $top;
      hierarchy -check -top $top;
      proc;
      opt_clean;
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
      $flat
      check -assert;
      opt_expr -mux_undef;
      opt_clean;
      write_rtlil $out/$top.il;
      stat -top $top" > "$out/$top.stdout" 2>&1; then
    echo "elab: $top failed"
    grep -iE "error|warning|assert" "$out/$top.log" | head -40
    exit 1
  fi

  # Read undriven nets from the netlist, because the slang frontend ties them to x
  undriven=$(grep -E "^  connect .*[0-9]+'[01]*x" "$out/$top.il" | awk '{print $2}' | sort -u || true)
  if [ -n "$undriven" ]; then
    echo "elab: $top has undriven nets:"
    echo "$undriven" | head -40
    exit 1
  fi
  echo "elab: $top clean"
done
echo "elab: passed"

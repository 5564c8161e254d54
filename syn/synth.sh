#!/usr/bin/env bash
# Block synthesis and timing on ASAP7
set -euo pipefail

block=${1:?usage: syn/synth.sh BLOCK [OUTDIR]}
out=${2:-build/synth/$block}
here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
period=${CLOCK_PERIOD_PS:-2083}
io_fraction=${IO_FRACTION:-0.3}
ram_access=${RAM_ACCESS_PS:-218}
ram_setup=${RAM_SETUP_PS:-50}
ram_hold=${RAM_HOLD_PS:-50}
max_flop_bits=${MAX_FLOP_BITS:-4096}
ram_mode=${RAM_MODE:-blackbox}
export CLOCK_PERIOD_PS=$period IO_FRACTION=$io_fraction SYNTH_RESET_UNTIMED=1 DESIGN_NAME=$block

# Set the parameters of blocks whose defaults are not their CFG_64 use
params=()
case $block in
  msf_isched_table) params=(-G READS=2) ;;
  # Give the select lookup the rotation (port + slot) mod 8 of a 64-port
  # stage, because its default table is zero and leaves nothing to time
  msf_clos_sel_lookup)
    table=$(python3 -c "print(\"1536'h%x\" % sum(((port + slot) % 8) << ((slot * 8 + port) * 3)
                                            for slot in range(64) for port in range(8)))")
    params=(-G "TABLE=$table") ;;
esac

# Check the tools and the platform
for tool in yosys sta python3; do
  command -v $tool >/dev/null || { echo "synth: $tool not found"; exit 1; }
done
platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
libdir=$platform/lib/NLDM
[ -d "$libdir" ] || { echo "synth: no ASAP7 platform at $platform"; exit 1; }

mkdir -p "$out/lib"
out=$(cd "$out" && pwd)
cd "$root"

# Unpack the slow-corner RVT libraries
libs=()
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  src=$libdir/asap7sc7p5t_$group.lib
  dst=$out/lib/asap7sc7p5t_$group.lib
  if [ -f "$src.gz" ]; then
    zcat "$src.gz" > "$dst"
  elif [ -f "$src" ]; then
    cp "$src" "$dst"
  else
    echo "synth: missing library $src"
    exit 1
  fi
  libs+=("$dst")
done
liberty_args=""
read_libs=""
for lib in "${libs[@]}"; do
  liberty_args+=" -liberty $lib"
  read_libs+="read_liberty -lib $lib; "
done
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"

# Elaborate with the RAM wrappers as black boxes. Drop their definitions
# before any hierarchy pass, because the frontend declares one set of port
# widths for all sizes and the pass would resize the other connections.
# In macro mode the wrappers are kept as layout builds them, with flops
# below 1,024 bits and the platform macros from there on.
sources="-f rtl/fabric_cell.f rtl/top/msf_fabric_cell_16.sv"
blackbox="--blackboxed-module msf_ram_sp --blackboxed-module msf_ram_1r1w"
macro_libs=()
macro_reads=""
for model in $(cat rtl/macros.f); do
  name=$(basename "$model" .sv)
  # Skip the shared model bodies, which are not platform macros
  case $name in msf_*) continue ;; esac
  macro_reads+="read_liberty -lib $platform/lib/NLDM/$name.lib; "
  if [ "$ram_mode" = macro ]; then
    macro_libs+=("$platform/lib/NLDM/$name.lib")
  fi
done
if [ "$ram_mode" = macro ]; then
  blackbox=""
fi

# Keep the hierarchy at the boundary of every unit below the block, so that
# each leaf is mapped once however often it is instantiated, and flatten the
# shared pieces into the unit that uses them. The frontend makes one module
# per distinct parameter set when instance caching is on.
units=$(python3 "$here/units.py" "$block")
keep=""
for unit in $units; do
  keep+=" $unit\$*"
done
keep_cmd=""
if [ -n "$keep" ]; then
  keep_cmd="setattr -mod -set keep_hierarchy 1 $keep;"
fi
echo "synth: $block, elaborating"
yosys -q -l "$out/elab.log" -p "
  $macro_reads
  read_slang -D SYNTHESIS -D MSF_RAM_MACROS $sources --top $block ${params[*]} $blackbox \
    --keep-hierarchy --disable-instance-caching=false;
  delete =A:blackbox;
  hierarchy -top $block;
  $keep_cmd
  proc;
  flatten;
  opt_clean;
  memory_collect;
  write_rtlil $out/elab.il" > /dev/null

python3 "$here/ram_macros.py" "$out/elab.il" "$out/ram.lib" "$out/ram.ys" \
  --access-ps "$ram_access" --setup-ps "$ram_setup" --hold-ps "$ram_hold" \
  --max-flop-bits "$max_flop_bits" | tee "$out/ram.txt"

# Map to ASAP7 cells
# Internal wire names are hidden before the last clean, so that a port keeps
# its own net and only a real connection between ports gets a buffer. A named
# flop or leaf output would otherwise hold the net, and the port beside it
# would be an alias that insbuf turns into one buffer per bit.
echo "set_driving_cell BUFx2_ASAP7_75t_R" > "$out/abc.constr"
echo "set_load 3.898" >> "$out/abc.constr"
echo "synth: $block, mapping to ASAP7 with a delay target of $period ps"
yosys -q -l "$out/synth.log" -p "
  read_rtlil $out/elab.il;
  $read_libs
  read_liberty -lib $out/ram.lib;
  $macro_reads
  script $out/ram.ys;
  hierarchy -check -top $block;
  synth -top $block -noabc;
  select -assert-none t:\$dlatch t:\$adlatch t:\$_DLATCH_*;
  rename -wire -suffix _reg t:\$_*DFF*;
  dfflibmap $liberty_args $dont_use;
  opt -undriven;
  abc -D $period -constr $out/abc.constr $liberty_args $dont_use;
  setundef -zero;
  hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L;
  rename -hide w:* x:* %d;
  splitnets;
  opt_clean -purge;
  insbuf -buf BUFx2_ASAP7_75t_R A Y;
  check -assert -mapped;
  tee -o $out/stat_modules.txt stat $liberty_args;
  write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v" > /dev/null

if grep -q "Resizing cell port" "$out/synth.log"; then
  echo "synth: RAM port widths do not match their macros"
  exit 1
fi

# Take the totals from the hierarchy of the statistics
# A flattened copy of the largest designs would need more memory than their
# mapping, and the totals of every kept module are already counted there.
awk '/^=== design hierarchy ===/ { found = 1 } found' "$out/stat_modules.txt" > "$out/stat.txt"
if [ ! -s "$out/stat.txt" ]; then
  cp "$out/stat_modules.txt" "$out/stat.txt"
fi

# Time the netlist
echo "${libs[*]} $out/ram.lib ${macro_libs[*]}" > "$out/libs.txt"
bash "$here/sta.sh" "$block" "$out" "$out"

#!/usr/bin/env bash
# Prove a mutant equivalent to the original design with eqy
set -uo pipefail

id=${1:?usage: run.sh <mutant id> [build folder]}
root=$(cd "$(dirname "$0")/../../.." && pwd)
table=$root/dv/mutants/mutants.tsv
config=$root/dv/mutants/equiv/$id.eqy
out=${2:-$root/build/equiv}/$id
limit=${EQUIV_TIMEOUT:-900}
memory_kb=${EQUIV_MEMORY_KB:-4000000}

fail() {
  echo "equiv $id: FAIL, $1"
  exit 1
}

command -v eqy >/dev/null || fail "eqy not found"
[ -f "$config" ] || fail "$config missing"
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || fail "no row in $table"
IFS=$'\t' read -r _ file line _ old new _ <<< "$row"

# Copy the sources twice and apply the fault to the gate copy
echo "equiv $id: $file line $line"
rm -rf "$out"
mkdir -p "$out/gold" "$out/gate"
cp -r "$root/rtl" "$out/gold/"
cp -r "$root/rtl" "$out/gate/"
cp "$root"/dv/mutants/equiv/*.sv "$out/" 2>/dev/null
cp "$config" "$out/"

OLD="$old" NEW="$new" LINE="$line" python3 - "$out/gate/$file" <<'PY' || fail "drawn line not found in $file"
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
want, at = os.environ["OLD"], int(os.environ["LINE"])
hits = [number for number, text in enumerate(lines) if text.strip() == want]
if not hits:
    sys.exit(1)
index = min(hits, key=lambda hit: abs(hit + 1 - at))
indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
cmp -s "$out/gold/$file" "$out/gate/$file" && fail "the fault left $file unchanged"

# Run the proof; only a full pass with proved partitions counts
# Cap memory and time, and end every process of the proof when it stops,
# because a timed-out eqy leaves its yosys running.
echo "equiv $id: running eqy in $out"
(cd "$out" && ulimit -v "$memory_kb" && exec setsid timeout "$limit" eqy -j 2 -f "$id.eqy" > eqy.log 2>&1) &
group=$!
wait "$group"
status=$?
kill -- -"$group" 2>/dev/null
proved=$(grep -c "Successfully proved equivalence of partition" "$out/eqy.log")
if [ $status -ne 0 ] || ! grep -q "DONE (PASS, rc=0)" "$out/eqy.log" || [ "$proved" -eq 0 ]; then
  tail -20 "$out/eqy.log"
  fail "eqy exit $status, see $out/eqy.log"
fi
echo "equiv $id: PASS, $proved partitions proved equivalent"

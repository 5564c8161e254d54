#!/usr/bin/env bash
# Apply each mutant to a copy and run the test that should catch it
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
selected=$root/dv/mutants/ci_tests.txt
waivers=$root/dv/mutants/waivers.tsv
out=${1:-$root/build/mutants}
scope=${2:-ci}
jobs=${MUTANT_JOBS:-4}
limit=${MUTANT_TIMEOUT:-1200}

[ -f "$table" ] || { echo "mutants: $table missing"; exit 1; }
mkdir -p "$out"

# Run one mutant: id file line kind old new test
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local work=$out/$id
  rm -rf "$work"
  mkdir -p "$work"
  rsync -a --exclude build --exclude .git "$root/" "$work/src/"

  # Find the drawn line, following it if edits above have moved it
  line=$(OLD="$old" LINE="$line" python3 - "$work/src/$file" <<'PY'
import os, sys
lines = [text.strip() for text in open(sys.argv[1]).read().split("\n")]
want, at = os.environ["OLD"], int(os.environ["LINE"])
hits = [number + 1 for number, text in enumerate(lines) if text == want]
print(min(hits, key=lambda hit: abs(hit - at)) if hits else 0)
PY
)
  if [ "$line" = 0 ]; then
    echo "$id GONE $file" > "$work/result"
    echo "mutants: $id GONE ($file)"
    return
  fi

  # Apply the fault, keeping the indentation
  OLD="$old" NEW="$new" LINE="$line" python3 - "$work/src/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["LINE"]) - 1
indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY

  # Run the test; only a test that built and then failed is a kill
  (cd "$work/src" && timeout "$limit" make --no-print-directory BUILD="$work/build" JOBS=2 "$test") \
    > "$work/log" 2>&1
  local status=$?
  local verdict
  if [ $status -eq 124 ]; then
    verdict=TIMEOUT
  elif ! grep -q ": running" "$work/log"; then
    verdict=NOBUILD
  elif [ $status -ne 0 ]; then
    verdict=KILLED
  else
    verdict=SURVIVED
  fi
  echo "$id $verdict $file:$line $test" > "$work/result"
  echo "mutants: $id $verdict ($test)"
  rm -rf "$work/build" "$work/src"
}
export -f run_one
export root out limit

# Pick the rows to run
rows=$(tail -n +2 "$table")
if [ "$scope" = ci ]; then
  [ -f "$selected" ] || { echo "mutants: $selected missing"; exit 1; }
  rows=$(echo "$rows" | awk -F'\t' 'NR==FNR { keep[$1] = 1; next } keep[$7]' "$selected" -)
fi
count=$(echo -n "$rows" | grep -c . || true)
echo "mutants: running $count mutants with $jobs jobs"
[ "$count" -gt 0 ] || { echo "mutants: nothing selected"; exit 1; }

echo "$rows" | while IFS=$'\t' read -r id file line kind old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _

# Summarize
fail=0
killed=0
for id in $(echo "$rows" | cut -f1); do
  result=$(cat "$out/$id/result" 2>/dev/null || echo "$id MISSING")
  verdict=$(echo "$result" | awk '{print $2}')
  case $verdict in
    KILLED) killed=$((killed + 1)) ;;
    *)
      if [ -f "$waivers" ] && grep -q "^$id"$'\t' "$waivers"; then
        echo "mutants: $result (waived: $(grep "^$id"$'\t' "$waivers" | cut -f2))"
      else
        echo "mutants: $result"
        fail=1
      fi
      ;;
  esac
done
echo "mutants: $killed of $count killed"
exit $fail

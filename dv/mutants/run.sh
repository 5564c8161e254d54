#!/usr/bin/env bash
# Mutant runs
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
selected=$root/dv/mutants/ci_tests.txt
waivers=$root/dv/mutants/waivers.tsv
equiv=$root/dv/mutants/equiv
out=${1:?usage: run.sh <out> ci|all|proofs | list <scope> | one <id> | check <scope>}
mode=${2:-ci}
jobs=${MUTANT_JOBS:-2}
build_jobs=${MUTANT_BUILD_JOBS:-1}
limit=${MUTANT_TIMEOUT:-3600}

[ -f "$table" ] || { echo "mutants: $table missing"; exit 1; }

# Print the rows of a scope, longest unit builds first
rows_of() {
  local rows
  rows=$(tail -n +2 "$table")
  if [ "$1" = ci ]; then
    [ -f "$selected" ] || { echo "mutants: $selected missing" >&2; return 1; }
    rows=$(echo "$rows" | awk -F'\t' 'NR == FNR { keep[$1] = 1; next } keep[$7]' "$selected" -)
  elif [ "$1" != all ]; then
    echo "mutants: unknown scope $1" >&2
    return 1
  fi
  echo "$rows" | awk -F'\t' '
    BEGIN {
      split("unit-ingress_sched unit-om unit-clos_core unit-credit_sched unit-voq_mgr unit-regs", slow, " ")
      for (i in slow) rank[slow[i]] = i
    }
    NF { print (($7 in rank) ? rank[$7] : 9) "\t" $0 }' | sort -s -t$'\t' -k1,1n | cut -f2-
}

# Run one mutant and record its verdict
run_one() {
  local id=$1
  local row file line old new test
  row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
  if [ -z "$row" ]; then
    echo "mutants: $id is not in $table"
    return 1
  fi
  IFS=$'\t' read -r id file line _ old new test <<< "$row"

  local work=$out/$id
  rm -rf "$work"
  mkdir -p "$work"
  rsync -a --exclude /build --exclude .git "$root/" "$work/src/"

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
    echo "$id GONE $file $test" > "$work/result"
    echo "mutants: $id GONE ($file)"
    record "$id" GONE
    rm -rf "$work/src"
    return 0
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

  # Run the test without coverage, since a mutant run needs only a verdict.
  # Keep the calling make's job server, if any, and drop its other flags and
  # variables.
  local start=$SECONDS
  local jobserver
  jobserver=$(echo " ${MAKEFLAGS:-}" | grep -oE -- ' -j[0-9]* --jobserver-auth=[^ ]+' || true)
  (cd "$work/src" && unset MFLAGS MAKELEVEL MAKEOVERRIDES && export MAKEFLAGS="$jobserver" &&
    timeout "$limit" make --no-print-directory BUILD="$work/build" JOBS="$build_jobs" \
      COVERAGE=0 "$test") \
    > "$work/log" 2>&1
  local status=$?

  # Only a test that built and then failed is a kill
  local verdict
  if [ $status -eq 124 ]; then
    verdict=TIMEOUT
  elif ! grep -q ": running$" "$work/log"; then
    verdict=NOBUILD
  elif [ $status -ne 0 ]; then
    verdict=KILLED
  else
    verdict=SURVIVED
  fi

  echo "$id $verdict $file:$line $test" > "$work/result"
  echo "mutants: $id $verdict ($test, $((SECONDS - start)) s)"
  record "$id" "$verdict"
  rm -rf "$work/build" "$work/src"
}

# A survivor listed in waivers.tsv, as equivalent (proved) or waived (not proved)
waived() {
  [ -f "$waivers" ] && grep -q "^$1"$'\t' "$waivers"
}

survivor_kind() {
  awk -F'\t' -v id="$1" '$1 == id { print $2 }' "$waivers"
}

# The requirements allow at most two waived survivors that no proof covers
waiver_count() {
  local count
  count=$(awk -F'\t' 'NR > 1 && $2 == "waived"' "$waivers" | grep -c .)
  echo "mutants: $count waived without a proof (at most 2 allowed)"
  [ "$count" -le 2 ]
}

# Write the CI result of one mutant: a kill passes, a waived survivor is a known failure
record() {
  [ -n "${MUTANT_RESULTS:-}" ] || return 0
  local outcome=fail
  if [ "$2" = KILLED ]; then
    outcome=pass
  elif [ "$2" = SURVIVED ] && waived "$1"; then
    outcome=known-fail
  fi
  mkdir -p "$MUTANT_RESULTS"
  echo "$outcome" > "$MUTANT_RESULTS/$1"
}

# Check the recorded verdicts of a scope
check() {
  local rows count fail=0 killed=0
  rows=$(rows_of "$1") || return 1
  count=$(echo -n "$rows" | grep -c .)
  [ "$count" -gt 0 ] || { echo "mutants: nothing selected"; return 1; }
  local id result verdict
  for id in $(echo "$rows" | cut -f1 | sort); do
    result=$(cat "$out/$id/result" 2>/dev/null || echo "$id MISSING")
    verdict=$(echo "$result" | awk '{ print $2 }')
    if [ "$verdict" = KILLED ]; then
      killed=$((killed + 1))
    elif [ "$verdict" = SURVIVED ] && waived "$id"; then
      echo "mutants: $result ($(survivor_kind "$id"): $(grep "^$id"$'\t' "$waivers" | cut -f3))"
    else
      echo "mutants: $result"
      fail=1
    fi
  done
  echo "mutants: $killed of $count killed"
  waiver_count || fail=1
  return $fail
}

case $mode in
  list)
    rows_of "${3:-ci}" | cut -f1,7
    ;;
  one)
    mkdir -p "$out"
    run_one "${3:?usage: run.sh <out> one <id>}"
    ;;
  check)
    check "${3:-ci}"
    ;;
  ci | all)
    mkdir -p "$out"
    rows=$(rows_of "$mode") || exit 1
    count=$(echo -n "$rows" | grep -c .)
    echo "mutants: running $count mutants, $jobs at a time"
    export -f run_one waived record
    export root table waivers equiv out limit build_jobs
    echo "$rows" | cut -f1 | xargs -P "$jobs" -I{} bash -c 'run_one {}'
    check "$mode"
    ;;
  proofs)
    # Run every proof of the survivors listed as equivalent, one result each
    results=${MUTANT_PROOF_RESULTS:-$(dirname "$out")/results/mutant-proof}
    rm -rf "$results"
    mkdir -p "$results"
    fail=0
    for id in $(awk -F'\t' 'NR > 1 && $2 == "equivalent" { print $1 }' "$waivers"); do
      proofs=$(cd "$equiv" && ls "$id".eqy "$id"-*.eqy "$id"-*.ys "$id"-*.same 2> /dev/null | sed 's/\.[a-z]*$//')
      if [ -z "$proofs" ]; then
        echo "mutants: $id is listed as equivalent but has no proof"
        echo fail > "$results/$id"
        fail=1
        continue
      fi
      for proof in $proofs; do
        echo "mutants: proving $proof"
        start=$SECONDS
        if bash "$equiv/run.sh" "$proof" "$out/equiv"; then
          echo "mutants: $proof PROVED in $((SECONDS - start)) s"
          echo pass > "$results/$proof"
        else
          echo "mutants: $proof NOT PROVED after $((SECONDS - start)) s"
          echo fail > "$results/$proof"
          fail=1
        fi
      done
    done
    waiver_count || fail=1
    exit $fail
    ;;
  *)
    echo "mutants: unknown mode $mode"
    exit 2
    ;;
esac

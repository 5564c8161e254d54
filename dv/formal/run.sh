#!/bin/bash
# Run one proof task or one simulation of a proof wrapper and record its result
#
#   run.sh prove <out> <name> <sby file> <task> <expect>
#   run.sh sim <out> <name> <top> <free bits> <expect> <cycles> <hold> <file>...
#
# <expect> is pass, or known-fail for a task listed as a known issue. The
# result goes to <out>/results/formal/<name>: pass, fail or known-fail.
set -uo pipefail

mode=$1
out=$(realpath -m "$2")
name=$3
shift 3
results=$out/results/formal
work=$out/formal/$name
mkdir -p "$results" "$work"
here=$(cd "$(dirname "$0")" && pwd)

# Write the result file, whatever happens below
result=fail
trap 'echo "$result" > "$results/$name"' EXIT

record() {
  local outcome=$1 expect=$2
  if [ "$outcome" = pass ] && [ "$expect" = pass ]; then
    result=pass
  elif [ "$outcome" = fail ] && [ "$expect" = known-fail ]; then
    result=known-fail
  else
    result=fail
  fi
  echo "formal $name: $outcome (expected $expect), recorded $result"
}

case $mode in
  prove)
    sby_file=$1 task=$2 expect=$3
    echo "formal $name: sby $(basename "$sby_file") $task"
    start=$(date +%s)
    (cd "$(dirname "$sby_file")" && sby -f -d "$work/run" "$(basename "$sby_file")" "$task") \
      > "$work/sby.log" 2>&1
    grep -E "summary: (engine|successful|failed|counterexample)|DONE" "$work/sby.log" |
      sed 's/^SBY [0-9:]* \[[^]]*\] /  /'
    status=$(grep -o "DONE ([A-Z]*" "$work/sby.log" | tail -1 | sed 's/DONE (//')
    echo "formal $name: $status in $(($(date +%s) - start)) s"
    # Only a finished proof or a counterexample counts, never an error
    case $status in
      PASS) record pass "$expect" ;;
      FAIL) record fail "$expect" ;;
      *) result=fail; echo "formal $name: no verdict ($status), recorded fail" ;;
    esac
    ;;
  sim)
    top=$1 free_w=$2 expect=$3 cycles=$4 hold=$5
    shift 5
    echo "formal $name: verilator $top"
    start=$(date +%s)
    if ! verilator --binary --timing --assert -Wno-fatal -O1 --build-jobs "${JOBS:-2}" \
        -Mdir "$work/obj" -o sim -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
        +incdir+"$here/common" -DFV_TOP="$top" -DFV_FREE_W="$free_w" \
        "$@" "$here/common/fv_sim.sv" --top-module fv_sim > "$work/build.log" 2>&1; then
      tail -20 "$work/build.log"
      echo "formal $name: build failed, recorded fail"
      exit 1
    fi
    echo "formal $name: built in $(($(date +%s) - start)) s, running $cycles cycles"
    (cd "$work" && ./obj/sim +cycles="$cycles" +hold="$hold" +verilator+seed+1) > "$work/run.log" 2>&1
    rc=$?
    grep -vE "^\s*$|^- " "$work/run.log" | tail -6 | sed 's/^/  /'
    if [ $rc -eq 0 ] && grep -q "^PASS" "$work/run.log"; then
      record pass "$expect"
    else
      record fail "$expect"
    fi
    ;;
  *)
    echo "run.sh: unknown mode $mode"
    exit 1
    ;;
esac

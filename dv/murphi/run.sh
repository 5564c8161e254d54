#!/usr/bin/env bash
# Protocol model runs

set -u

if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: $0 <builddir> [run]" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
build=$1
only=${2:-}
limit=${MODEL_LIMIT:-300}
memory_kb=3000000
failures=0
shown=0

# Check the tools
for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: $tool not found" >&2
    exit 1
  fi
done
mkdir -p "$build"

# Run one configuration of a model
#   run_model NAME SOURCE EXPECT OVERRIDE...
# EXPECT is "pass" or the exact error message that a run with a fix switched
# off must give. Each OVERRIDE is "CONST value" and must match one constant
# of SOURCE.
run_model() {
  local name=$1
  local source=$2
  local expect=$3
  shift 3
  local model="$build/$name.m"
  local log="$build/$name.log"
  if [ -n "$only" ] && [ "$name" != "$only" ]; then
    return
  fi

  cp "$here/$source" "$model"
  local override
  for override in "$@"; do
    local const=${override%% *}
    local value=${override#* }
    if ! grep -q "^  $const: " "$model"; then
      echo "model $name: no constant $const in $source"
      failures=$((failures + 1))
      return
    fi
    sed -i "s/^  $const: [^;]*;/  $const: $value;/" "$model"
  done

  # Search for an expected error on one thread, so that the first error found,
  # and its message, is the same on every run
  local threads=2
  if [ "$expect" != "pass" ]; then
    threads=1
  fi

  echo "model $name: generating and compiling"
  if ! rumur --threads "$threads" --deadlock-detection stuck "$model" --output "$build/$name.c" \
    > "$build/$name.gen.log" 2>&1; then
    echo "model $name: FAIL, rumur rejected the model"
    tail -5 "$build/$name.gen.log"
    failures=$((failures + 1))
    return
  fi
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread > "$build/$name.cc.log" 2>&1; then
    echo "model $name: FAIL, verifier did not compile"
    tail -5 "$build/$name.cc.log"
    failures=$((failures + 1))
    return
  fi

  echo "model $name: checking (limit ${limit}s)"
  local start=$SECONDS
  (ulimit -v "$memory_kb" && exec timeout "$limit" "$build/$name") > "$log" 2>&1
  local rc=$?
  local took=$((SECONDS - start))
  local states
  states=$(grep -A2 "State Space Explored" "$log" | tail -1 | sed 's/^[[:space:]]*//')
  local error
  error=$(grep -A2 "error trace for the error" "$log" | tail -1 | sed 's/^[[:space:]]*//')
  if [ -z "$error" ]; then
    error=$(grep -m1 "^[[:space:]]*liveness property .* violated" "$log" | sed 's/^[[:space:]]*//; s/:$//')
  fi

  if [ "$rc" -eq 124 ]; then
    echo "model $name: FAIL, still running after ${limit}s"
    failures=$((failures + 1))
  elif [ "$expect" = "pass" ]; then
    if [ "$rc" -eq 0 ] && grep -q "No error found" "$log"; then
      echo "model $name: pass in ${took}s, $states"
      grep "cover " "$log" | sed "s/^[[:space:]]*/model $name:   /"
    else
      echo "model $name: FAIL (exit $rc) ${error:-see $log}"
      grep "not hit" "$log" | sed "s/^[[:space:]]*/model $name:   /"
      failures=$((failures + 1))
    fi
  elif [ "$error" = "$expect" ]; then
    echo "model $name: fault shown as expected in ${took}s, $states: $error"
    shown=$((shown + 1))
  else
    echo "model $name: FAIL, expected the error \"$expect\", got \"${error:-none}\""
    failures=$((failures + 1))
  fi
}

# Request and credit plane
run_model plane_outputs plane.m pass \
  "LOSS_BUDGET 0" "FLUSH_BUDGET 0"
run_model plane_classes plane.m pass \
  "NOUT 1" "NCLS 2" "CAP 2" "PARK_BUDGET 1" "FLUSH_BUDGET 0"
run_model plane_sources plane.m pass \
  "NSRC 2" "NOUT 1" "CAP 2" "START 7" "PARK_BUDGET 1" "LOSS_BUDGET 0" "FLUSH_BUDGET 0" \
  "CELL_BUDGET 1"
run_model plane_return_race plane.m pass \
  "NOUT 1" "NCLS 2" "CAP 1" "LOSS_BUDGET 0" "PARK_BUDGET 1"
run_model plane_bound_wrap plane.m pass \
  "NOUT 1" "CAP 2" "LOSS_BUDGET 0" "PARK_BUDGET 1"

# Port restart, with the fixes of the specification and with each switched off
run_model plane_restart plane.m pass \
  "NOUT 1" "CAP 2" "PORT_RESET 1" "LOSS_BUDGET 0" "PARK_BUDGET 1"
run_model plane_port_reset plane.m \
  'liveness property "every restart completes, every cell drains and the credits come home" violated' \
  "NOUT 1" "CAP 2" "PORT_RESET 1" "LOSS_BUDGET 0" "PARK_BUDGET 1" "FLUSH_BUDGET 0" "CLEAR_EPOCH 0"
run_model plane_restart_lossy plane.m pass \
  "NOUT 1" "CAP 2" "PORT_RESET 1" "FLUSH_BUDGET 0" "PARK_BUDGET 1"
run_model plane_restart_loss plane.m "OM: restarted port leaves credits outstanding" \
  "NOUT 1" "CAP 2" "PORT_RESET 1" "FLUSH_BUDGET 0" "PARK_BUDGET 1" "CLEAR_RECLAIM 0"
run_model plane_restart_residue plane.m pass \
  "NOUT 1" "CAP 3" "PORT_RESET 1" "FLUSH_BUDGET 0" "PARK_BUDGET 1" "LOSS_LANE 1" "LOSS_DRAIN 1"
run_model plane_residue_leak plane.m \
  "OM: restarted port leaves the credits of a lost absolute return outstanding" \
  "NOUT 1" "CAP 3" "PORT_RESET 1" "FLUSH_BUDGET 0" "PARK_BUDGET 1" "LOSS_LANE 1" "LOSS_DRAIN 1" \
  "CLEAR_RECLAIM 0"
run_model plane_restart_reclaim plane.m pass \
  "NOUT 1" "CAP 2" "CELL_BUDGET 1" "START 7" "PARK_BUDGET 1" "FLUSH_BUDGET 0" "PORT_RESET 1"

# Cancelled requests (plane_bound_wrap passes with them), with each fix switched off
run_model plane_phantom plane.m 'invariant "no phantom request" failed' \
  "NOUT 1" "CAP 2" "LOSS_BUDGET 0" "PARK_BUDGET 1" "CANCEL 0"
run_model plane_cancel_cross plane.m 'invariant "no request lost" failed' \
  "NOUT 1" "CAP 2" "LOSS_BUDGET 0" "PARK_BUDGET 1" "EXCESS_REREQUEST 0"
run_model plane_pending_wrap plane.m "OM: requested count below the allowance" \
  "NOUT 1" "CAP 2" "LOSS_BUDGET 0" "PARK_BUDGET 1" "PENDING_CHECK 0"
run_model plane_cancel_lossy plane.m pass \
  "NOUT 1" "CAP 2" "PARK_BUDGET 1"

# Output disable, flush and reset
run_model plane_output_reset plane.m pass \
  "NOUT 1" "CAP 2" "LOSS_BUDGET 0" "FLUSH_BUDGET 0" "PARK_BUDGET 1" "OUT_DISABLE 1"
run_model plane_output_clear plane.m 'invariant "credit conservation" failed' \
  "NOUT 1" "CAP 2" "LOSS_BUDGET 0" "FLUSH_BUDGET 0" "PARK_BUDGET 1" "OUT_DISABLE 1" \
  "OUT_RESET_PLANE 1"

# Port reset under traffic: grants, voids and the epoch
run_model plane_reset_order plane.m pass \
  "NOUT 1" "CAP 2" "PORT_RESET 1" "LOSS_BUDGET 0" "FLUSH_BUDGET 0" "PARK_BUDGET 0" "ALLOC 1"
run_model plane_reset_void plane.m pass \
  "NOUT 1" "CAP 2" "PORT_RESET 1" "LOSS_BUDGET 0" "FLUSH_BUDGET 0" "PARK_BUDGET 1" "ALLOC 1" \
  "RESET_ORDER 0" "CELL_BUDGET 1" "START 7"
run_model plane_reset_lossy plane.m pass \
  "NOUT 1" "CAP 2" "PORT_RESET 1" "FLUSH_BUDGET 0" "PARK_BUDGET 0" "ALLOC 1"
run_model plane_reset_grant_lost plane.m 'invariant "every grant lands in the VOMQ bank" failed' \
  "NOUT 1" "CAP 2" "PORT_RESET 1" "LOSS_BUDGET 0" "FLUSH_BUDGET 0" "PARK_BUDGET 1" "ALLOC 1" \
  "RESET_ORDER 0" "RESET_VOID 0"
run_model plane_restart_twice plane.m pass \
  "NOUT 1" "CAP 2" "PORT_RESET 2" "LOSS_BUDGET 0" "FLUSH_BUDGET 0" "PARK_BUDGET 1"
run_model plane_restart_early plane.m "port: CLEARED before the port cleared" \
  "NOUT 1" "CAP 2" "PORT_RESET 2" "LOSS_BUDGET 0" "FLUSH_BUDGET 0" "PARK_BUDGET 1" \
  "RESTART_AFTER_RUN 0"
run_model plane_epoch_reset plane.m 'invariant "credit conservation" failed' \
  "NOUT 1" "CAP 2" "PORT_RESET 2" "LOSS_BUDGET 0" "FLUSH_BUDGET 0" "PARK_BUDGET 1" "EPOCH_KEPT 0"
run_model plane_fatal_restart plane.m pass \
  "NOUT 1" "CAP 2" "PORT_RESET 1" "FATAL 1" "LOSS_BUDGET 0" "FLUSH_BUDGET 0" "PARK_BUDGET 1"
run_model plane_fatal_leak plane.m "OM: restarted port leaves credits outstanding" \
  "NOUT 1" "CAP 2" "PORT_RESET 1" "FATAL 1" "LOSS_BUDGET 0" "FLUSH_BUDGET 0" "PARK_BUDGET 1" \
  "CLEAR_RECLAIM 0"
run_model plane_healthy_source plane.m pass \
  "NSRC 2" "NOUT 1" "CAP 2" "START 7" "PARK_BUDGET 0" "LOSS_BUDGET 0" "FLUSH_BUDGET 0" \
  "CELL_BUDGET 1" "PORT_RESET 1"

# Output flush and reset behind a stalled egress
run_model output_reset output.m pass
run_model output_flush_stall output.m "deadlock" "READ_ANY 0"
run_model output_fifo_clear output.m 'invariant "every cell delivered once or counted" failed' \
  "FIFO_COUNT 0"
run_model output_beat_cut output.m "egress: offered beat withdrawn by the output reset" \
  "BEAT_WAIT 0"

# Allocator and port pipeline
run_model pipeline_order pipeline.m pass \
  "SIDE_CELLS 0" "DROPS 0" "CHECK_PROGRESS 0"
run_model pipeline_choice pipeline.m pass \
  "OTHER_CELLS 0"
run_model pipeline_hold_empty pipeline.m "flow out of order at the COM" \
  "SIDE_CELLS 0" "DROPS 0" "CHECK_PROGRESS 0" "HOLD_RULE 1"
run_model pipeline_alloc_row pipeline.m "allocator and VOMQ bank disagree on occupancy" \
  "SIDE_CELLS 0" "DROPS 0" "CHECK_PROGRESS 0" "ALLOC_XOR 0"

# The key test of the refined hold decides only from a VOMQ depth of 4 at
# k = 2. This search does not end within the limit, so it runs only by name.
if [ "$only" = pipeline_key_test ]; then
  run_model pipeline_key_test pipeline.m "flow out of order at the COM" \
    "SIDE_CELLS 0" "DROPS 0" "CHECK_PROGRESS 0" "DEPTH 4" "OTHER_CELLS 2" "LAST_CELLS 1" \
    "HOLD_RULE 2"
fi

# The bound on cancelled changes is not decisive at two cells, so this run
# passes too; it runs only by name.
if [ "$only" = plane_cancel_unbounded ]; then
  run_model plane_cancel_unbounded plane.m pass \
    "NOUT 1" "CAP 2" "LOSS_BUDGET 0" "PARK_BUDGET 1" "CAN_BOUND 0"
fi

echo "model: $failures failed, $shown faults shown with their fix switched off"
if [ "$failures" -ne 0 ]; then
  exit 1
fi
echo "model: passed"

#!/bin/bash
# Run the bank allocator proofs into <build>/om_bank
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
out=$(realpath -m "${1:-build/formal}")/om_bank
mkdir -p "$out"
cd "$here" || exit 1
for task in undersized headroom; do
  echo "om_bank: $task"
  sby -f -d "$out/$task" om_bank.sby "$task" > "$out/$task.log" 2>&1
  rc=$?
  grep -E "summary|DONE" "$out/$task.log" | sed 's/^SBY [0-9:]* \[[^]]*\] /  /'
  if [ "$rc" -ne 0 ]; then
    echo "om_bank: $task did not give its expected result"
    exit 1
  fi
done
echo "om_bank: passed"

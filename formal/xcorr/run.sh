#!/bin/sh
# Runs every task of xcorr.sby. A task passes only when sby reports DONE (PASS).
set -u
cd "$(dirname "$0")"
out="${BUILD:-../../build/formal/xcorr}"
mkdir -p "$out"
status=0
for task in lag_prod lag_small energy_prod energy_small csa; do
  if sby -f -d "$out/$task" xcorr.sby "$task" > "$out/$task.log" 2>&1 \
      && grep -q "DONE (PASS" "$out/$task.log"; then
    echo "PASS $task"
  else
    echo "FAIL $task, see $out/$task.log"
    status=1
  fi
done
exit $status

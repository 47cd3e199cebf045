#!/usr/bin/env bash
# =============================================================================
# run_unit.sh : run one unit-test make target and write its result line
# =============================================================================
# usage: run_unit.sh TARGET SECONDS RESULT
set -u
target=$1
limit=$2
result=$3
log=${result%.result}.log

timeout --kill-after=10 "$limit" "${MAKE:-make}" --no-print-directory "$target" > "$log" 2>&1
rc=$?
if [ $rc -eq 0 ]; then
  line="PASS $target"
elif [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
  line="FAIL $target: wall-clock limit of $limit s reached"
else
  line="FAIL $target: make exited with status $rc (log: $log)"
fi
echo "$line" > "$result"
echo "$line"

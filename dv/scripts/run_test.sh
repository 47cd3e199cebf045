#!/usr/bin/env bash
# =============================================================================
# run_test.sh : run one harness test and write its result line
# =============================================================================
# usage: run_test.sh VSTV TEST SEED SECONDS RESULT
set -u
vstv=$1
name=$2
seed=$3
limit=$4
result=$5
log=${result%.result}.log

[ -x "$vstv" ] || { echo "FAIL $name: $vstv is missing (the harness did not build)" | tee "$result"; exit 0; }

timeout --kill-after=10 "$limit" "$vstv" --test "$name" --seed "$seed" > "$log" 2>&1
rc=$?
line=$(grep -E "^(PASS|FAIL) $name( |:|$)" "$log" | tail -1)
if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
  line="FAIL $name: wall-clock limit of $limit s reached"
elif [ -z "$line" ]; then
  line="FAIL $name: exited with status $rc and no result line"
elif [ $rc -ne 0 ] && [ "${line#PASS}" != "$line" ]; then
  line="FAIL $name: exited with status $rc after its PASS line"
fi
echo "$line" > "$result"
echo "$line"

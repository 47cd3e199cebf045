#!/usr/bin/env bash
# =============================================================================
# run_test.sh : one coverage run of the harness
# =============================================================================
# usage: run_test.sh BINARY TEST SEED SECONDS FOLDER
set -u
binary=$1
name=$2
seed=$3
limit=$4
folder=$5

rm -f "$folder/$name.dat"
timeout --kill-after=10 "$limit" "$binary" --test "$name" --seed "$seed" \
  "+verilator+coverage+file+$folder/$name.dat" > "$folder/$name.log" 2>&1
rc=$?
line=$(grep -E "^(PASS|FAIL) $name( |:|$)" "$folder/$name.log" | tail -1)
if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
  echo "coverage run: FAIL $name: wall-clock limit of $limit s reached"
  exit 1
fi
if [ $rc -gt 128 ]; then
  echo "coverage run: FAIL $name: crashed with signal $((rc - 128))"
  exit 1
fi
echo "coverage run: ${line:-FAIL $name: exited with status $rc and no result line}"
if [ ! -s "$folder/$name.dat" ]; then
  echo "coverage run: FAIL $name: left no data file"
  exit 1
fi

#!/usr/bin/env bash
# =============================================================================
# run_test.sh : one coverage run of the harness
# =============================================================================
# usage: run_test.sh BINARY TEST SEED SECONDS FOLDER
#
# Writes FOLDER/TEST.dat, .log, .result (one PASS or FAIL line for the run)
# and .time (the test name and its wall-clock seconds). A run passes when it
# ends on its own and leaves its data file. The test's own verdict is quoted
# in the line, and make test is where it counts.
set -u
binary=$1
name=$2
seed=$3
limit=$4
folder=$5
result=$folder/$name.result

rm -f "$folder/$name.dat"
start=$(date +%s)
timeout --kill-after=10 "$limit" "$binary" --test "$name" --seed "$seed" \
  "+verilator+coverage+file+$folder/$name.dat" > "$folder/$name.log" 2>&1
rc=$?
seconds=$(( $(date +%s) - start ))
echo "$name $seconds" > "$folder/$name.time"

verdict=$(grep -E "^(PASS|FAIL) $name( |:|$)" "$folder/$name.log" | tail -1 | cut -c1-4)
if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
  line="FAIL coverage run $name: wall-clock limit of $limit s reached"
elif [ $rc -gt 128 ]; then
  line="FAIL coverage run $name: crashed with signal $((rc - 128))"
elif [ -z "$verdict" ]; then
  line="FAIL coverage run $name: exited with status $rc and no result line"
elif [ ! -s "$folder/$name.dat" ]; then
  line="FAIL coverage run $name: left no data file"
else
  line="PASS coverage run $name: data written in $seconds s, test $verdict"
fi
echo "$line" > "$result"
echo "$line"

#!/usr/bin/env bash
# =============================================================================
# run_all.sh : coverage runs, merge, report and summary
# =============================================================================
# usage: run_all.sh FOLDER SEED JOBS SECONDS TARGET MIN_COVERS EXCLUSIONS TEST...
#
# FOLDER holds vstv-cov. The runs start longest first, by the times of the
# previous run in FOLDER/durations.txt, so that the longest tests do not
# finish last on one job. The last line is `N passed, N failed`, counting
# the three coverage checks and every run that did not end cleanly. The
# verdicts of the tests themselves are counted by make test.
set -u
folder=$1
seed=$2
jobs=$3
limit=$4
target=$5
min_covers=$6
exclusions=$7
shift 7

data=$folder/dat
durations=$folder/durations.txt
rm -rf "$data"
mkdir -p "$data"
start=$(date +%s)

# Longest first; tests without a previous time go ahead of all others
for name in "$@"; do
  seconds=$(awk -v n="$name" '$1 == n { print $2 }' "$durations" 2>/dev/null)
  echo "${seconds:-999999} $name"
done | sort -k1,1nr | awk '{ print $2 }' |
  xargs -P "$jobs" -I{} dv/coverage/run_test.sh "$folder/vstv-cov" {} "$seed" "$limit" "$data" > /dev/null

cat "$data"/*.time > "$durations" 2>/dev/null

# Merge and report
checks="coverage_lines coverage_branches coverage_covers"
if ls "$data"/*.dat > /dev/null 2>&1 &&
   verilator_coverage --write "$folder/merged.dat" "$data"/*.dat > "$folder/merge.log" 2>&1; then
  python3 dv/coverage/report.py --data "$folder/merged.dat" --exclusions "$exclusions" \
    --target "$target" --min-covers "$min_covers" --tests $# --runs "$data" \
    --annotate "$folder/uncovered.txt" --results "$data"
else
  cat "$folder/merge.log" 2>/dev/null
  for check in $checks; do
    echo "FAIL $check: the coverage data could not be merged" > "$data/$check.result"
  done
fi
for check in $checks; do
  [ -f "$data/$check.result" ] || echo "FAIL $check: no result from the report" > "$data/$check.result"
done

echo "coverage: $# runs with $jobs jobs in $(( $(date +%s) - start )) s"
results=()
for name in "$@"; do
  grep -q '^PASS' "$data/$name.result" 2>/dev/null || results+=("$data/$name.result")
done
for check in $checks; do results+=("$data/$check.result"); done
dv/scripts/summarize.sh /dev/null "${results[@]}"

#!/usr/bin/env bash
# =============================================================================
# summarize.sh : print every result and count them, known failures apart
# =============================================================================
# usage: summarize.sh KNOWN_FAILURES RESULT...
set -u
known_file=$1
shift

declare -A known
if [ -f "$known_file" ]; then
  while read -r name _; do
    [ -n "$name" ] && [ "${name#\#}" = "$name" ] && known[$name]=1
  done < "$known_file"
fi

passed=0
failed=0
known_failed=0
for result in "$@"; do
  name=$(basename "$result" .result)
  name=${name#unit.}
  if [ -f "$result" ]; then
    line=$(cat "$result")
  else
    line="FAIL $name: no result"
  fi
  case "$line" in
    PASS*)
      passed=$((passed + 1))
      echo "$line"
      ;;
    *)
      if [ -n "${known[$name]:-}" ]; then
        known_failed=$((known_failed + 1))
        echo "FAIL (known) ${line#FAIL }"
      else
        failed=$((failed + 1))
        echo "$line"
      fi
      ;;
  esac
done

[ $known_failed -gt 0 ] && echo "$known_failed known failures, listed in dv/known_failures.txt"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

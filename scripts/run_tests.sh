#!/usr/bin/env bash
# Usage: run_tests.sh OUTDIR [NAME_REGEX]
# Runs every row of the test list in parallel and prints the closing count.
# Failures listed as known are reported apart and do not set the exit code.
set -euo pipefail

outdir=$1
filter=${2:-.}
test_list=${TEST_LIST:-dv/tests.list}
known_list=${KNOWN_LIST:-dv/known_failures.list}
jobs=${JOBS:-$(nproc)}

rm -rf "$outdir"
mkdir -p "$outdir"

rows=$(grep -vE '^\s*(#|$)' "$test_list" | awk -v pattern="$filter" '$1 ~ pattern')
if [[ -z $rows ]]; then
  echo "no test matches '$filter' in $test_list"
  echo "0 passed, 1 failed"
  exit 1
fi

echo "running $(wc -l <<<"$rows") tests from $test_list on $jobs jobs"
echo "$rows" | xargs -P "$jobs" -L 1 bash scripts/run_one.sh "$outdir"

# SUMMARY
passed=0
failed=0
known=0
echo
echo "SUMMARY"
while read -r name _; do
  verdict=$(cat "$outdir/$name.result" 2>/dev/null || echo "FAIL no result")
  reason=$(awk -v test_name="$name" '$1 == test_name { $1 = ""; sub(/^ /, ""); print }' "$known_list")
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
    [[ -z $reason ]] || echo "FIXED $name: listed as known, now passes"
  elif [[ -n $reason ]]; then
    known=$((known + 1))
    echo "KNOWN-FAIL $name: $reason"
  else
    failed=$((failed + 1))
    echo "FAIL $name: $verdict (log $outdir/$name.log)"
  fi
done <<<"$rows"

# The closing line counts the failures that fail the run. A listed failure is
# reported on its own line just above it.
if [[ $known -gt 0 ]]; then
  echo "known failures: $known failed as listed in $known_list, not counted below"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]

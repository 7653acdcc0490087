#!/usr/bin/env bash
# Usage: mutants_run.sh ID [OUTROOT]
# Applies one row of the mutant table to a copy of the tree and runs its test
# there. Prints KILLED, SURVIVED or ERROR. Only a failing test kills a mutant,
# so a build error or a wall-clock time-out is an ERROR, and ERROR exits 1.
set -euo pipefail

id=$1
outroot=${2:-build/mutants}
table=${MUTANT_TABLE:-mutants/table.tsv}

row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
if [[ -z $row ]]; then
  echo "$id ERROR no such row in $table"
  exit 1
fi
IFS=$'\t' read -r _ unit file line _ old new test status <<<"$row"

copy=$outroot/$id
rm -rf "$copy"
mkdir -p "$copy"
tar -C . --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

# Apply the fault to the copy alone.
if ! OLD=$old NEW=$new LINE=$line perl -i -pe '
    if ($. == $ENV{LINE}) {
      my $at = index($_, $ENV{OLD});
      if ($at < 0) { $missing = 1 } else { substr($_, $at, length $ENV{OLD}) = $ENV{NEW} }
    }
    END { exit 3 if $missing }' "$copy/$file"; then
  echo "$id ERROR line $file:$line no longer holds the old text"
  exit 1
fi

if [[ $test == - ]]; then
  echo "$id ERROR no test named for unit $unit"
  exit 1
fi

(cd "$copy" && JOBS=1 scripts/run_tests.sh build/tests "^${test}\$" >build-mutant.log 2>&1) || true
verdict=$(cat "$copy/build/tests/$test.result" 2>/dev/null || echo "ERROR no result")

case $verdict in
  PASS) echo "$id SURVIVED $test ($status)" ;;
  FAIL*) echo "$id KILLED $test: ${verdict#FAIL }" ;;
  *)
    echo "$id ERROR $test: $verdict"
    exit 1
    ;;
esac

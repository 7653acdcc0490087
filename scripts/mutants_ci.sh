#!/usr/bin/env bash
# Usage: mutants_ci.sh OUTROOT
# Runs every row of the mutant table. A drawn row must be killed by its test.
# An EQUIVALENT row is proved again by eqy, or by SymbiYosys on the miter it
# names. A WAIVED row, and an OPEN row (a survivor listed in
# doc/known_issues.rst), is reported with its reason. A row whose unit is
# missing from mutants/ci_units.list, a survivor, a failed proof or an ERROR
# fails the run.
set -euo pipefail

outroot=$1
table=${MUTANT_TABLE:-mutants/table.tsv}
units=$(grep -vE '^\s*(#|$)' mutants/ci_units.list || true)

tests=()
proofs=()
notes=()
unlisted=()
waived=0
open=0
while IFS=$'\t' read -r id unit _ _ _ _ _ _ status; do
  [[ $id == id || $id == \#* || -z $id ]] && continue
  if ! grep -qx "$unit" <<<"$units"; then
    unlisted+=("$id ERROR unit $unit is not in mutants/ci_units.list")
    continue
  fi
  case $status in
    WAIVED*)
      notes+=("$id WAIVED ${status#WAIVED: }")
      waived=$((waived + 1))
      ;;
    OPEN*)
      notes+=("$id OPEN ${status#OPEN: }")
      open=$((open + 1))
      ;;
    EQUIVALENT*) proofs+=("$id") ;;
    *) tests+=("$id") ;;
  esac
done <"$table"

if [[ ${#unlisted[@]} -gt 0 ]]; then
  printf '%s\n' "${unlisted[@]}"
  exit 1
fi

# The proofs start first, because the longest of them sets the wall time.
# Their time-out only guards against a hung proof. On a machine loaded far
# past its cores, m030 and m036 ran past 10 minutes.
echo "running ${#tests[@]} mutant tests and ${#proofs[@]} equivalence proofs on ${JOBS:-$(nproc)} jobs"
results=$(
  {
    [[ ${#proofs[@]} -eq 0 ]] || printf 'proof %s\n' "${proofs[@]}"
    [[ ${#tests[@]} -eq 0 ]] || printf 'test %s\n' "${tests[@]}"
  } | xargs -P "${JOBS:-$(nproc)}" -L 1 bash -c '
    if [[ $0 == test ]]; then
      scripts/mutants_run.sh "$1" "'"$outroot"'" || true
    else
      verdict=$(timeout "${MUTANT_EQY_TIMEOUT:-1200}" scripts/mutants_eqy.sh "$1" "'"$outroot"'/eqy") || true
      echo "${verdict:-$1 NOT PROVED (failed or timed out)}"
    fi'
)
echo "$results"
[[ ${#notes[@]} -eq 0 ]] || printf '%s\n' "${notes[@]}"

killed=$(grep -c ' KILLED ' <<<"$results" || true)
survived=$(grep -c ' SURVIVED ' <<<"$results" || true)
errors=$(grep -c ' ERROR ' <<<"$results" || true)
proved=$(grep -c ' EQUIVALENT$' <<<"$results" || true)
unproved=$(grep -c ' NOT PROVED' <<<"$results" || true)

echo "mutants: $killed killed, $proved proved, $waived waived, $open open, $survived survived, $errors errors, $unproved not proved"
[[ $survived -eq 0 && $errors -eq 0 && $unproved -eq 0 && $waived -le 2 ]]

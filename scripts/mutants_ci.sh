#!/usr/bin/env bash
# Usage: mutants_ci.sh OUTROOT
# Runs the mutants of the units listed in mutants/ci_units.list. A drawn row
# must be killed by its test. An EQUIVALENT row is proved again by eqy, or by
# SymbiYosys on the miter it names, unless its proof is listed in
# MUTANT_EQY_SKIP. A WAIVED row, and an OPEN row (a survivor listed in
# doc/known_issues.rst), is reported with its reason.
# A survivor, a failed proof or an ERROR fails the run.
set -euo pipefail

outroot=$1
table=${MUTANT_TABLE:-mutants/table.tsv}
units=$(grep -vE '^\s*(#|$)' mutants/ci_units.list || true)
# The whole-module proof of m019 takes about 13 minutes of CPU, past the CI
# budget, so CI leaves it out unless MUTANT_EQY_SKIP is set otherwise.
skip=${MUTANT_EQY_SKIP-m019}

tests=()
proofs=()
notes=()
if [[ -n $units ]]; then
  while IFS=$'\t' read -r id unit _ _ _ _ _ _ status; do
    [[ $id == id || $id == \#* ]] && continue
    grep -qx "$unit" <<<"$units" || continue
    case $status in
      WAIVED*) notes+=("$id WAIVED ${status#WAIVED: }") ;;
      OPEN*) notes+=("$id OPEN ${status#OPEN: }") ;;
      EQUIVALENT*)
        if grep -qw "$id" <<<"$skip"; then
          notes+=("$id NOT RUN: its eqy proof is past the CI budget and left out by MUTANT_EQY_SKIP")
        else
          proofs+=("$id")
        fi
        ;;
      *) tests+=("$id") ;;
    esac
  done <"$table"
fi

if [[ $((${#tests[@]} + ${#proofs[@]})) -eq 0 ]]; then
  [[ ${#notes[@]} -eq 0 ]] || printf '%s\n' "${notes[@]}"
  echo "0 mutants run in CI"
  exit 0
fi

echo "running ${#tests[@]} mutant tests and ${#proofs[@]} equivalence proofs on ${JOBS:-$(nproc)} jobs"
results=$(
  {
    [[ ${#tests[@]} -eq 0 ]] || printf 'test %s\n' "${tests[@]}"
    [[ ${#proofs[@]} -eq 0 ]] || printf 'proof %s\n' "${proofs[@]}"
  } | xargs -P "${JOBS:-$(nproc)}" -L 1 bash -c '
    if [[ $0 == test ]]; then
      scripts/mutants_run.sh "$1" "'"$outroot"'" || true
    else
      timeout "${MUTANT_EQY_TIMEOUT:-600}" scripts/mutants_eqy.sh "$1" "'"$outroot"'/eqy" ||
        echo "$1 NOT PROVED (failed or timed out)"
    fi'
)
echo "$results"
[[ ${#notes[@]} -eq 0 ]] || printf '%s\n' "${notes[@]}"

killed=$(grep -c ' KILLED ' <<<"$results" || true)
survived=$(grep -c ' SURVIVED ' <<<"$results" || true)
errors=$(grep -c ' ERROR ' <<<"$results" || true)
proved=$(grep -c ' EQUIVALENT$' <<<"$results" || true)
unproved=$(grep -c ' NOT PROVED' <<<"$results" || true)

echo "mutants: $killed killed, $survived survived, $errors errors, $proved proved equivalent, $unproved not proved, ${#notes[@]} not run"
[[ $survived -eq 0 && $errors -eq 0 && $unproved -eq 0 ]]

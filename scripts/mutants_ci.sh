#!/usr/bin/env bash
# Usage: mutants_ci.sh OUTROOT
# Runs the mutants of the units listed in mutants/ci_units.list. A survivor
# fails unless its status is WAIVED or EQUIVALENT, and an ERROR always fails.
set -euo pipefail

outroot=$1
table=${MUTANT_TABLE:-mutants/table.tsv}
units=$(grep -vE '^\s*(#|$)' mutants/ci_units.list || true)

ids=()
if [[ -n $units ]]; then
  while IFS=$'\t' read -r id unit _ _ _ _ _ _ status; do
    [[ $id == id || $id == \#* ]] && continue
    if grep -qx "$unit" <<<"$units"; then
      ids+=("$id")
    fi
  done <"$table"
fi

if [[ ${#ids[@]} -eq 0 ]]; then
  echo "0 mutants in CI"
  exit 0
fi

echo "running ${#ids[@]} mutants on ${JOBS:-$(nproc)} jobs"
results=$(printf '%s\n' "${ids[@]}" |
  xargs -P "${JOBS:-$(nproc)}" -I{} bash -c "scripts/mutants_run.sh {} '$outroot' || true")
echo "$results"

killed=$(grep -c ' KILLED ' <<<"$results" || true)
errors=$(grep -c ' ERROR ' <<<"$results" || true)
survived=0
waived=0
while read -r id verdict _; do
  [[ $verdict == SURVIVED ]] || continue
  status=$(awk -F '\t' -v id="$id" '$1 == id { print $9 }' "$table")
  if [[ $status == WAIVED* || $status == EQUIVALENT* ]]; then
    waived=$((waived + 1))
  else
    survived=$((survived + 1))
  fi
done <<<"$results"

echo "mutants: $killed killed, $survived survived, $waived waived or equivalent, $errors errors"
[[ $survived -eq 0 && $errors -eq 0 ]]

#!/usr/bin/env bash
# Usage: formal.sh OUTDIR [NAME_REGEX]
# Runs every proof of dv/formal in parallel. Only a proof that ends in PASS
# passes. A failed, undecided, timed-out or broken proof fails the run.
set -euo pipefail

outdir=$(realpath -m "$1")
filter=${2:-.}
jobs=${JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-600}

command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }

rm -rf "$outdir"
mkdir -p "$outdir"

proofs=$(cd dv/formal && ls *.sby | sed 's/\.sby$//' | grep -E "$filter" || true)
if [[ -z $proofs ]]; then
  echo "no proof matches '$filter' in dv/formal"
  exit 1
fi

# A bounded proof must name its depth, so the depth in the test plan can be
# checked against it.
for proof in $proofs; do
  mode=$(awk '$1 == "mode" { print $2 }' "dv/formal/$proof.sby")
  case $mode in
    prove) ;;
    bmc) grep -qE '^depth [0-9]+' "dv/formal/$proof.sby" || { echo "$proof: bmc without a depth"; exit 1; } ;;
    *) echo "$proof: mode '$mode' is neither prove nor bmc"; exit 1 ;;
  esac
done

echo "running $(wc -w <<<"$proofs") proofs on $jobs jobs"
run_one() {
  local proof=$1 outdir=$2 limit=$3 start status
  start=$(date +%s)
  if (cd dv/formal && timeout "$limit" sby -f -d "$outdir/$proof" "$proof.sby" >"$outdir/$proof.log" 2>&1); then
    status=PASS
  else
    status=$(grep -oE 'DONE \([A-Z]+' "$outdir/$proof.log" | tail -1 | sed 's/DONE (//')
    status=${status:-TIMEOUT}
  fi
  echo "$proof $status $(($(date +%s) - start))s"
}
export -f run_one
results=$(printf '%s\n' $proofs | xargs -P "$jobs" -I{} bash -c "run_one {} '$outdir' '$limit'")
sort <<<"$results"

failed=$(awk '$2 != "PASS"' <<<"$results" | wc -l)
echo "formal: $(($(wc -l <<<"$results") - failed)) passed, $failed failed"
[[ $failed -eq 0 ]]

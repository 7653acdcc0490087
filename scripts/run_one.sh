#!/usr/bin/env bash
# Usage: run_one.sh OUTDIR NAME SIMULATOR FILELIST TOP SEED BUILD PARAMETERS
# Writes OUTDIR/NAME.log and a one-line verdict in OUTDIR/NAME.result:
# PASS, FAIL, TIMEOUT or BUILD-ERROR, followed by the reason.
set -uo pipefail

outdir=$1
name=$2
simulator=$3
filelist=$4
top=$5
seed=$6
parameters=${8:-}
[[ -n $parameters ]] || parameters=-

log=$outdir/$name.log
result=$outdir/$name.result
workdir=$outdir/work/$name

case $simulator in
  sim) runner=${SIM_ONE:-tools/sim_one.sh} ;;
  verilator) runner=scripts/verilator_one.sh ;;
  *)
    echo "FAIL unknown simulator $simulator" >"$result"
    exit 0
    ;;
esac

status=0
timeout "${TEST_TIMEOUT:-1200}" bash "$runner" "$filelist" "$top" "$seed" "$parameters" "$workdir" \
  >"$log" 2>&1 || status=$?

if [[ $status -eq 124 ]]; then
  verdict="TIMEOUT after ${TEST_TIMEOUT:-1200} s"
elif [[ $status -eq 90 ]]; then
  verdict="BUILD-ERROR"
elif grep -qE '^FAIL' "$log"; then
  verdict="FAIL $(grep -m1 -E '^FAIL' "$log")"
elif grep -qiE 'assertion failed|^%Error|^error' "$log"; then
  verdict="FAIL $(grep -m1 -iE 'assertion failed|^%Error|^error' "$log")"
elif [[ $status -ne 0 ]]; then
  verdict="FAIL exit code $status"
elif grep -qE '^PASS' "$log"; then
  verdict="PASS"
else
  verdict="FAIL printed neither PASS nor FAIL"
fi

echo "$verdict" >"$result"
printf '%-28s %s\n' "$name" "$verdict"

#!/usr/bin/env bash
# Usage: elab_one.sh FILELIST MODELLIST TOP...
# Refuses latches, combinational loops and undriven or multiply driven nets.
# The macros are black boxes declared by their simulation models.
set -euo pipefail

filelist=$1
modellist=$2
shift 2

tops=()
for top in "$@"; do
  tops+=(--top "$top")
done

trusted=()
for model in $(grep -v '^#' "$modellist"); do
  trusted+=(--ours "$model" --blackbox "$(basename "$model" .v)")
done

echo "+ gatesyn lint ${tops[*]} --rules chip --no-latches [macro black boxes] -f $filelist"
log=$(mktemp)
status=0
gatesyn lint "${tops[@]}" --rules chip --no-latches "${trusted[@]}" -f "$filelist" >"$log" 2>&1 || status=$?
cat "$log"

# A warning is a finding too, for example a read that can pass the end of an array.
if grep -q '^Warning:' "$log"; then
  [[ $status -ne 0 ]] || status=1
fi
rm -f "$log"
exit "$status"

#!/usr/bin/env bash
# Usage: gls_one.sh NAME NETLIST FILE_LIST TOP PARAMETERS WORK_DIR
# One simulation of a synthesized netlist from unknown values, with the kit's
# cell models and no timing. PARAMETERS is NAME=VALUE[,...], or -.
set -uo pipefail

name=$1
netlist=$2
file_list=$3
top=$4
parameters=$5
work_dir=$6

cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
cells=()
for model in "$cell_dir"/*RVT*.v "$cell_dir"/empty.v; do
  [[ -f $model ]] || { echo "gls_one.sh: missing cell models in $cell_dir" >&2; exit 2; }
  cells+=(-v "$model")
done
[[ -f $netlist ]] || { echo "gls_one.sh: missing netlist $netlist" >&2; exit 2; }
# NAME=VALUE sets a parameter of the top and +NAME=VALUE is a plusarg.
overrides=()
if [[ $parameters != - ]]; then
  for assignment in ${parameters//,/ }; do
    if [[ $assignment == +* ]]; then
      overrides+=("$assignment")
    else
      overrides+=("-G$assignment")
    fi
  done
fi

mkdir -p "$work_dir"
log=$work_dir/$name.log
result=$work_dir/$name.result
command=(poppy sim --timescale 1ns/1ps -nospecify "${cells[@]}" -f "$file_list" "$netlist"
  --top "$top" "${overrides[@]}" --seed 1 --timeout "${GLS_TIMEOUT:-3600}")
echo "+ ${command[*]} > $log"
start=$(date +%s)
"${command[@]}" >"$log" 2>&1
status=$?
echo "elapsed $(($(date +%s) - start)) s" >>"$log"

# A run passes only on exit 0 with its PASS line and no FAIL line.
if [[ $status -eq 0 ]] && grep -qE '^PASS' "$log" && ! grep -qE '^FAIL' "$log"; then
  echo "PASS" >"$result"
else
  echo "FAIL exit $status $(grep -m1 -E '^FAIL|[Ee]rror' "$log")" >"$result"
fi
echo "$name: $(cat "$result") ($(tail -1 "$log"))"
[[ $(cat "$result") == PASS ]]

#!/usr/bin/env bash
# Usage: verilator_one.sh FILELIST TOP SEED PARAMETERS WORKDIR
# Exit 90 means the design did not build, anything else is the run's own code.
set -uo pipefail

filelist=$1
top=$2
seed=$3
parameters=$4
workdir=$5

overrides=()
if [[ $parameters != - ]]; then
  for assignment in ${parameters//,/ }; do
    overrides+=("-G${assignment}")
  done
fi

mkdir -p "$workdir"

# Warnings are not fatal here because lint owns them. Registers start from
# random values, so nothing may rely on an initial value.
build=(verilator --binary --timing --assert -Wno-fatal --timescale 1ns/1ps
  --x-initial unique --x-assign unique -j 2
  -f "$filelist" --top-module "$top" "${overrides[@]}"
  -Mdir "$workdir/obj" -o "$top")

echo "+ ${build[*]}"
if ! "${build[@]}" >"$workdir/build.log" 2>&1; then
  cat "$workdir/build.log"
  exit 90
fi

echo "+ $workdir/obj/$top +verilator+seed+$seed +verilator+rand+reset+2"
exec "$workdir/obj/$top" "+verilator+seed+$seed" +verilator+rand+reset+2

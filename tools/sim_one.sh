#!/usr/bin/env bash
# Usage: sim_one.sh FILELIST TOP SEED PARAMETERS WORKDIR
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
common=(--timescale 1ns/1ps -f "$filelist" --top "$top" "${overrides[@]}")

echo "+ poppy sim --lint-only ${common[*]}"
if ! poppy sim --lint-only "${common[@]}"; then
  exit 90
fi

echo "+ poppy sim ${common[*]} --seed $seed"
exec poppy sim "${common[@]}" --seed "$seed"

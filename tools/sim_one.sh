#!/usr/bin/env bash
# Usage: sim_one.sh FILELIST TOP SEED PARAMETERS WORKDIR
# Exit 90 means the design did not build, anything else is the run's own code.
set -uo pipefail

filelist=$1
top=$2
seed=$3
parameters=$4
workdir=$5

# RANDOM_START=MODULE is not a parameter: it starts MODULE from random register values.
overrides=()
start=()
if [[ $parameters != - ]]; then
  for assignment in ${parameters//,/ }; do
    if [[ $assignment == RANDOM_START=* ]]; then
      start=(--two-state="random:${seed}" --two-state-module "${assignment#RANDOM_START=}")
    else
      overrides+=("-G${assignment}")
    fi
  done
fi

mkdir -p "$workdir"
common=(--timescale 1ns/1ps -f "$filelist" --top "$top" "${overrides[@]}")

echo "+ poppy sim --lint-only ${common[*]}"
if ! poppy sim --lint-only "${common[@]}"; then
  exit 90
fi

echo "+ poppy sim ${common[*]} ${start[*]} --seed $seed"
exec poppy sim "${common[@]}" "${start[@]}" --seed "$seed"

#!/usr/bin/env bash
# Usage: sim_batch.sh WORKDIR FILELIST TOP SEED PARAMETERS JOBS TIMEOUT
# WORKDIR/rows holds one test a line: its name, its seed and then its
# plusargs. Every test runs on one compile and leaves WORKDIR/NAME.log and
# WORKDIR/NAME.status, the run's exit code: 90 when the design did not build,
# 124 after TIMEOUT s. SEED is the seed of the build, which a random start
# state is drawn from.
set -uo pipefail

workdir=$1
filelist=$2
top=$3
seed=$4
parameters=$5
jobs=$6
limit=$7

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

common=(--timescale 1ns/1ps -f "$filelist" --top "$top" "${overrides[@]}")
names=()
lanes=$workdir/lanes
: >"$lanes"
while read -r name row_seed plusargs; do
  names+=("$name")
  echo "+ROW=$name $plusargs --seed $row_seed" >>"$lanes"
done <"$workdir/rows"

# ONE COMPILE, EVERY ROW
# A seed in a lane stands for the batch's seed in that row alone.
rm -rf "$workdir/batch"
batch=(poppy batch --plain --lanes "$lanes" --out "$workdir/batch" -j "$jobs" --timeout "$limit"
  "${common[@]}" "${start[@]}" --seed "$seed")
"${batch[@]}" >"$workdir/batch.log" 2>&1
batch_status=$?

# BUILD CHECK
# A batch whose design does not compile records every row as exit 1, so the
# elaboration alone runs after any batch that did not pass and tells a build
# error (90) apart from failing tests. Passing batches skip it.
if [[ $batch_status -ne 0 ]]; then
  echo "+ poppy sim --lint-only ${common[*]}" >"$workdir/lint.log"
  if ! poppy sim --lint-only "${common[@]}" >>"$workdir/lint.log" 2>&1; then
    for name in "${names[@]}"; do
      cp "$workdir/lint.log" "$workdir/$name.log"
      echo 90 >"$workdir/$name.status"
    done
    exit 0
  fi
fi

# A row that the batch records as ended but whose output folder it never
# wrote (seen once while the disk was full) runs again alone, so that
# its verdict comes from its own output.
for index in "${!names[@]}"; do
  [[ -d $workdir/batch/rows/$index ]] && continue
  grep -q "^$index " "$workdir/batch/records.txt" 2>/dev/null || continue
  read -r -a plusargs <<<"$(sed -n "$((index + 1))p" "$lanes")"
  mkdir -p "$workdir/batch/rows/$index"
  echo "+ poppy sim ${common[*]} ${start[*]} --seed $seed ${plusargs[*]} (alone, no output from the batch)" \
    >"$workdir/batch/rows/$index/stderr"
  timeout "$limit" poppy sim "${common[@]}" "${start[@]}" --seed "$seed" "${plusargs[@]}" \
    >"$workdir/batch/rows/$index/stdout" 2>>"$workdir/batch/rows/$index/stderr"
  rerun=$?
  case $rerun in
    124) verdict="timeout" ;;
    *) verdict="V EXIT status=$rerun" ;;
  esac
  awk -v row="$index" -v verdict="$verdict" '$1 == row { print row, verdict; next } { print }' \
    "$workdir/batch/records.txt" >"$workdir/batch/records.new" &&
    mv "$workdir/batch/records.new" "$workdir/batch/records.txt"
done

for index in "${!names[@]}"; do
  name=${names[$index]}
  log=$workdir/$name.log
  {
    echo "+ ${batch[*]}"
    echo "+ row $index: $(sed -n "$((index + 1))p" "$lanes")"
    cat "$workdir/batch/rows/$index/stdout" "$workdir/batch/rows/$index/stderr" 2>/dev/null
  } >"$log"
  record=$(awk -v row="$index" '$1 == row { $1 = ""; sub(/^ /, ""); print }' "$workdir/batch/records.txt" 2>/dev/null)
  case $record in
    "V EXIT status="*) status=${record#V EXIT status=} ;;
    *timeout*) status=124 ;;
    *)
      echo "batch record: ${record:-none}" >>"$log"
      cat "$workdir/batch.log" >>"$log"
      status=1
      ;;
  esac
  echo "$status" >"$workdir/$name.status"
done

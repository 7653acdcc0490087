#!/usr/bin/env bash
# Usage: pnr_run.sh NAME TOP PARAMETERS FILE_LIST UTILIZATION BLOCKS RUN_DIR
# One layout run: gatesyn, the stock flow on laypnr, the report check and eqcheck.
# BLOCKS is a comma list of earlier runs placed as hardened blocks, or -. A run
# that another line takes as a block (PNR_BLOCK=1) also writes its abstract.
set -uo pipefail

name=$1
top=$2
parameters=$3
file_list=$4
utilization=$5
blocks=$6
dir=$7
tools=$(dirname "$0")
results=$dir/flow/results/asap7/$name/base
failed=()
mkdir -p "$dir"

# BLOCK VIEWS
# Each block is the routed layout of its own line, as a LEF abstract, a timing
# model per corner and its GDS, all in that run's results folder.
views=()
modules=()
if [[ $blocks != - ]]; then
  for block in ${blocks//,/ }; do
    module=$(awk -v run="$block" '$1 == run {print $2}' "$PNR_LIST")
    view=$PNR_DIR/$block/flow/results/asap7/$block/base/$module
    if [[ -z $module || ! -f $view.lef || ! -f ${view}_WC.lib || ! -f ${view}_BC.lib ]]; then
      echo "pnr_run.sh: $name needs block $block laid out first, with its abstract" >&2
      echo "blocks" >"$dir/failed"
      exit 1
    fi
    views+=("$(realpath "$view")")
    modules+=("$module")
  done
fi
export PNR_BLOCK_VIEWS="${views[*]}" PNR_BLOCK_MODULES="${modules[*]}"

# SYNTHESIS
if [[ -n ${PNR_KEEP_SYNTH:-} && -f $dir/synth/netlist.v ]]; then
  echo "pnr: $name keeps its netlist"
elif ! "$tools/pnr_synth.sh" "$top" "$parameters" "$file_list" "$dir/synth"; then
  echo "$name:synthesis" >"$dir/failed"
  exit 1
fi
echo "$PNR_CORES" >"$dir/cores"

# LAYOUT AND CHECKS
if PNR_UTILIZATION=$utilization "$tools/pnr_layout.sh" "$name" "$top" "$dir/synth/netlist.v" "$dir/flow"; then
  python3 "$PNR_REPORT" run "$name" "$dir/flow" "$dir/layout.json" || failed+=("$name:signoff")
  "$tools/pnr_eqcheck.sh" "$top" "$parameters" "$file_list" "$results/6_final.v" "$dir/synth/stages" "$dir/eq" ||
    failed+=("$name:eqcheck")
  if [[ ${PNR_BLOCK:-} == 1 ]]; then
    "$tools/pnr_abstract.sh" "$name" "$top" "$dir/flow" || failed+=("$name:abstract")
  fi
else
  failed+=("$name:flow")
  python3 "$PNR_REPORT" run "$name" "$dir/flow" "$dir/layout.json" || true
fi

if [[ ${#failed[@]} -gt 0 ]]; then
  echo "${failed[*]}" >"$dir/failed"
  exit 1
fi
rm -f "$dir/failed"

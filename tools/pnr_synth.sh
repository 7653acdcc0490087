#!/usr/bin/env bash
# Usage: pnr_synth.sh TOP PARAMETERS FILE_LIST OUT_DIR
# Synthesis for layout: the netlist, and the inner stages that guide the equivalence check.
# PARAMETERS is NAME=VALUE[,NAME=VALUE...], or - for the defaults.
set -euo pipefail

top=$1
parameters=$2
file_list=$3
out_dir=$4

if [[ -z ${FLOW_HOME:-} ]]; then
  echo "pnr_synth.sh: FLOW_HOME is not set, so the ASAP7 libraries cannot be found" >&2
  exit 2
fi
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

# LIBRARIES
# Standard cells first, since the first library sets the time unit.
lib_args=()
for lib in $SYNTH_CELL_LIBS $SYNTH_MACRO_LIBS; do
  if [[ ! -f $lib_dir/$lib ]]; then
    echo "pnr_synth.sh: missing library $lib_dir/$lib" >&2
    exit 2
  fi
  lib_args+=(--lib "$lib_dir/$lib")
done
dont_use_args=()
for pattern in $SYNTH_DONT_USE; do
  dont_use_args+=(--dont-use "$pattern")
done
param_args=()
if [[ $parameters != - ]]; then
  for assignment in ${parameters//,/ }; do
    param_args+=(-G "$assignment")
  done
fi

# HARDENED BLOCKS
# Each block stays an instance, timed by its WC model after the macro libraries.
block_args=()
for module in ${PNR_BLOCK_MODULES:-}; do
  block_args+=(--blackbox "$module")
done
for view in ${PNR_BLOCK_VIEWS:-}; do
  lib_args+=(--lib "${view}_WC.lib")
done

# RUN
rm -rf "$out_dir"
mkdir -p "$out_dir"
log=$out_dir/synth.log
command=(gatesyn --top "$top" "${param_args[@]}" --language 1364-2005 -f "$file_list"
  "${block_args[@]}" "${lib_args[@]}" "${dont_use_args[@]}" --sdc "$PNR_SDC" --reset rst_n --same-polarity
  --effort "$SYNTH_EFFORT" --threads "$PNR_THREADS" --stages "$out_dir/stages" -o "$out_dir/netlist.v")
echo "+ gatesyn --top $top ${param_args[*]} -f $file_list --sdc $PNR_SDC --stages $out_dir/stages -o $out_dir/netlist.v > $log"
echo "${command[*]}" >"$out_dir/command"
start=$(date +%s)
status=0
timeout "${PNR_SYNTH_TIMEOUT:-3600}" "${command[@]}" >"$log" 2>&1 || status=$?
echo "elapsed $(($(date +%s) - start)) s" >>"$log"
if [[ $status -ne 0 ]]; then
  echo "pnr_synth.sh: $top failed with exit $status, see $log" >&2
  grep -iE '^(error|fatal)' "$log" | head -20 >&2 || true
  exit 1
fi

# A block was laid out at the parameters of its own line, so its instances are
# written without them (OUT-019) and name the block's abstract. A block that
# the top instantiates with two sets of parameters cannot be one layout.
for module in ${PNR_BLOCK_MODULES:-}; do
  sets=$({ grep -oE "^\s*$module #\(.*\) " "$out_dir/netlist.v" || true; } | sed -E 's/^\s*//' | sort -u | wc -l)
  if [[ $sets -gt 1 ]]; then
    echo "pnr_synth.sh: block $module is instantiated with $sets sets of parameters" >&2
    exit 1
  fi
  sed -i -E "s/^(\s*$module) #\(.*\) /\1 /" "$out_dir/netlist.v"
done

#!/usr/bin/env bash
# Usage: pnr_layout.sh RUN TOP NETLIST WORK_DIR
# Runs the stock flow on the router from a synthesized netlist, through to GDS.
set -euo pipefail

run=$1
top=$2
netlist=$(realpath "$3")
work_dir=$4

if [[ -z ${FLOW_HOME:-} || ! -f $FLOW_HOME/Makefile ]]; then
  echo "pnr_layout.sh: FLOW_HOME does not hold the flow scripts" >&2
  exit 2
fi
config=$(realpath "$PNR_CONFIG")
router=$(command -v laypnr) || { echo "pnr_layout.sh: laypnr not found" >&2; exit 2; }

rm -rf "$work_dir"
mkdir -p "$work_dir"
work_dir=$(realpath "$work_dir")
results=$work_dir/results/asap7/$run/base
mkdir -p "$results"

# The netlist and SDC are put in place by hand, and -o keeps make from
# synthesizing them again at every stage.
cp "$netlist" "$results/1_2_yosys.v"
cp "$PNR_SDC" "$results/1_2_yosys.sdc"

export PNR_TOP=$top PNR_RUN=$run PNR_NETLIST=$netlist
log=$work_dir/flow.log
echo "+ make -f \$FLOW_HOME/Makefile DESIGN_CONFIG=$config OPENROAD_EXE=$router NUM_CORES=$PNR_CORES finish > $log"
start=$(date +%s)
status=0
(cd "$work_dir" && timeout "${PNR_TIMEOUT:-7200}" make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$config" WORK_HOME="$work_dir" \
  OPENROAD_EXE="$router" NUM_CORES="$PNR_CORES" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish) >"$log" 2>&1 || status=$?
echo "elapsed $(($(date +%s) - start)) s" | tee -a "$log"
if [[ $status -ne 0 ]]; then
  echo "pnr_layout.sh: $run stopped with exit $status, see $log" >&2
  grep -E '^\[ERROR|^Error' "$log" | head -10 >&2 || true
  exit 1
fi

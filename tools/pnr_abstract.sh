#!/usr/bin/env bash
# Usage: pnr_abstract.sh RUN TOP WORK_DIR
# Writes the LEF abstract and the WC and BC timing models of a routed run with
# the stock flow's generate_abstract step on laypnr, for a parent run to place.
set -euo pipefail

run=$1
top=$2
work_dir=$(realpath "$3")
config=$(realpath "$PNR_CONFIG")
router=$(command -v laypnr) || { echo "pnr_abstract.sh: laypnr not found" >&2; exit 2; }
results=$work_dir/results/asap7/$run/base

export PNR_TOP=$top PNR_RUN=$run PNR_NETLIST=$results/1_2_yosys.v PNR_BLOCK=1
log=$work_dir/abstract.log
echo "+ make -f \$FLOW_HOME/Makefile DESIGN_CONFIG=$config OPENROAD_EXE=$router do-generate_abstract > $log"
status=0
(cd "$work_dir" && make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$config" WORK_HOME="$work_dir" \
  OPENROAD_EXE="$router" NUM_CORES="$PNR_CORES" do-generate_abstract) >"$log" 2>&1 || status=$?

for view in "$top.lef" "${top}_WC.lib" "${top}_BC.lib" 6_final.gds; do
  if [[ ! -s $results/$view ]]; then
    echo "pnr_abstract.sh: $run has no $view (exit $status), see $log" >&2
    exit 1
  fi
done

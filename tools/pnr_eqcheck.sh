#!/usr/bin/env bash
# Usage: pnr_eqcheck.sh TOP PARAMETERS FILE_LIST NETLIST STAGES_DIR EQ_DIR
# Proves a routed netlist equal to its RTL, with the macros compared at their pins.
# PARAMETERS is NAME=VALUE[,NAME=VALUE...], or - for the defaults.
set -euo pipefail

top=$1
parameters=$2
file_list=$3
netlist=$4
stages=$5
eq_dir=$6

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
param_args=()
if [[ $parameters != - ]]; then
  for assignment in ${parameters//,/ }; do
    param_args+=(-G "$assignment")
  done
fi
macro_args=()
for lib in $SYNTH_MACRO_LIBS; do
  macro_args+=(--lib "$lib_dir/$lib")
done

# Hardened blocks are compared at their pins, as the macros are, and each is
# proved in its own run.
for module in ${PNR_BLOCK_MODULES:-}; do
  macro_args+=(--blackbox "$module")
done

# The checker refuses paths through links and inputs in its own folder, so it
# runs in the real folder with its inputs one folder below.
rm -rf "$eq_dir"
mkdir -p "$eq_dir/in"
echo "failed before the check" >"$eq_dir/result"
eq_dir=$(realpath "$eq_dir")
cp "$netlist" "$eq_dir/in/net.v"
cp -r "$stages" "$eq_dir/in/stages"

log=$eq_dir/eq.log
echo "+ gatesyn ref --top $top ${param_args[*]} -f $file_list -o $eq_dir/in/ref.v"
gatesyn ref --top "$top" "${param_args[@]}" --language 1364-2005 -f "$file_list" \
  "${macro_args[@]}" -o "$eq_dir/in/ref.v" --findings "$eq_dir/in/ref.found" >"$eq_dir/ref.log" 2>&1 ||
  { echo "pnr_eqcheck.sh: reference of $top failed, see $eq_dir/ref.log" >&2; exit 1; }

# Physical cells of the layout (taps, fillers, decaps) have no function and are dropped.
libs=()
for lib in $SYNTH_CELL_LIBS $SYNTH_MACRO_LIBS; do
  libs+=("'$lib_dir/$lib'")
done
cat >"$eq_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(IFS=,; echo "${libs[*]}")]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']
threads: $PNR_THREADS
budget_wall_s: ${PNR_EQ_WALL:-3600}
report_json: 'report.json'
log_file: 'eq.log'
JOB

echo "+ eqcheck --config $eq_dir/job.yaml"
status=0
(cd "$eq_dir" && eqcheck --config job.yaml >console.log 2>&1) || status=$?
grep -h 'Verdict' "$eq_dir/console.log" || true

# Only exit 0 is a proof. Exit 2 (no answer within the budget) fails as well.
if [[ $status -ne 0 ]]; then
  echo "failed exit $status" >"$eq_dir/result"
  echo "pnr_eqcheck.sh: $top not proved equal (exit $status), see $log" >&2
  exit 1
fi
echo "proved" >"$eq_dir/result"

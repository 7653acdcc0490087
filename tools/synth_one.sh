#!/usr/bin/env bash
# Usage: synth_one.sh NAME TOP PARAMETERS OUTDIR SOURCE...
# A SOURCE is a file list (.f), an include folder (+incdir+DIR) or a file.
# PARAMETERS is NAME=VALUE[,NAME=VALUE...], or - for the defaults.
set -euo pipefail

name=$1
top=$2
parameters=$3
out_dir=$4
shift 4

if [[ -z ${FLOW_HOME:-} ]]; then
  echo "synth_one.sh: FLOW_HOME is not set, so the ASAP7 libraries cannot be found" >&2
  exit 2
fi
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
tools_dir=$(cd "$(dirname "$0")" && pwd)

# LIBRARIES
# Standard cells first, since the first library sets the time unit.
libs=()
for lib in $SYNTH_CELL_LIBS $SYNTH_MACRO_LIBS; do
  if [[ ! -f $lib_dir/$lib ]]; then
    echo "synth_one.sh: missing library $lib_dir/$lib" >&2
    exit 2
  fi
  libs+=("$lib_dir/$lib")
done

# SOURCES
# Lists may overlap once the build lists hold the units, so keep the first of each file.
declare -A seen=()
sources=()
incdirs=()
add_source() {
  if [[ -z ${seen[$1]:-} ]]; then
    seen[$1]=1
    sources+=("$1")
  fi
}
add_incdir() {
  local dir=${1#+incdir+}
  dir=${dir%+}
  if [[ -z ${seen[inc:$dir]:-} ]]; then
    seen[inc:$dir]=1
    incdirs+=("$dir")
  fi
}
for item in "$@"; do
  if [[ $item == +incdir+* ]]; then
    add_incdir "$item"
  elif [[ $item == *.f ]]; then
    [[ -f $item ]] || { echo "synth_one.sh: missing file list $item" >&2; exit 2; }
    while read -r word; do
      case $word in
        '' | '#'* | '//'*) ;;
        +incdir+*) add_incdir "$word" ;;
        *) add_source "$word" ;;
      esac
    done <"$item"
  else
    add_source "$item"
  fi
done
for source in "${sources[@]}"; do
  [[ -f $source ]] || { echo "synth_one.sh: missing source $source" >&2; exit 2; }
done

params=()
if [[ $parameters != - ]]; then
  params=(${parameters//,/ })
fi

# RUN
rm -rf "$out_dir"
mkdir -p "$out_dir"
log=$out_dir/synth.log

export SYNTH_TOP=$top
export SYNTH_OUT=$out_dir
export SYNTH_LIBS="${libs[*]}"
export SYNTH_INCDIRS="${incdirs[*]}"
export SYNTH_SOURCES="${sources[*]}"
export SYNTH_PARAMS="${params[*]}"
export SYNTH_DONT_USE
export SYNTH_SDC
export SYNTH_THREADS
export SYNTH_EFFORT
export SYNTH_PATHS
if [[ $top == hsl_top_* ]]; then
  export SYNTH_UNITS="${SYNTH_TOP_UNITS:-}"
else
  export SYNTH_UNITS=""
fi

echo "+ gatesyn tools/synth_one.tcl  [$name: $top ${params[*]}] > $log"
start=$(date +%s)
status=0
timeout "${SYNTH_TIMEOUT:-900}" gatesyn "$tools_dir/synth_one.tcl" >"$log" 2>&1 || status=$?
echo "elapsed $(($(date +%s) - start)) s" >>"$log"

if [[ $status -ne 0 ]]; then
  echo "synth_one.sh: $name failed with exit $status, see $log" >&2
  grep -iE '^(error|fatal)' "$log" | head -20 >&2 || true
  exit 1
fi

python3 "$tools_dir/synth_report.py" unit "$name" "$top" "$parameters" "$out_dir"

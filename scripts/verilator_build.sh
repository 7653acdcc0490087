#!/usr/bin/env bash
# Usage: verilator_build.sh BUILDDIR FILELIST TOP PARAMETERS
# Builds BUILDDIR/obj/TOP with line and user coverage, or keeps the build there
# when its command is the same and no source is newer. Exit 90 means the
# design did not build.
set -uo pipefail

builddir=$1
filelist=$2
top=$3
parameters=$4

overrides=()
if [[ $parameters != - ]]; then
  for assignment in ${parameters//,/ }; do
    overrides+=("-G${assignment}")
  done
fi

mkdir -p "$builddir"
exec 9>"$builddir/lock"
flock 9

# Warnings are not fatal here because lint owns them. Registers start from
# random values, so nothing may rely on an initial value. The same build
# serves the tests and coverage, so it always counts lines, branches and
# covergroups.
# The start-up code runs once and is compiled without optimization, and so is
# the rest when VERILATOR_OPT_FAST says so.
# VERILATOR_OUTPUT_GROUPS cuts the C++ into more files than build jobs, which
# a large testbench needs because one file per job made the top-level one a
# single compile of about 100 MB. Small testbenches build faster without it.
groups=()
[[ -z ${VERILATOR_OUTPUT_GROUPS:-} ]] || groups=(--output-groups "$VERILATOR_OUTPUT_GROUPS")
# A configuration file beside the file list (NAME.vlt for NAME.f) is read
# with it.
config=()
[[ ! -f ${filelist%.f}.vlt ]] || config=("${filelist%.f}.vlt")
options=(--binary --timing --assert -Wno-fatal --timescale 1ns/1ps
  --x-initial unique --x-assign unique --coverage-line --coverage-user
  "${groups[@]}" -MAKEFLAGS OPT_FAST=${VERILATOR_OPT_FAST:--O1} -MAKEFLAGS OPT_SLOW=-O0
  "${config[@]}" -f "$filelist" --top-module "$top" "${overrides[@]}"
  -Mdir "$builddir/obj" -o "$top")
build=(verilator -j "${VERILATOR_BUILD_JOBS:-2}" "${options[@]}")

# Every build compiles the same Verilator runtime, which took most of the
# time of a unit testbench build, so the compiler cache serves it once.
if command -v ccache >/dev/null; then
  export CCACHE_DIR=${CCACHE_DIR:-$(cd "$(dirname "$builddir")" && pwd)/ccache}
  build+=(-MAKEFLAGS OBJCACHE=ccache)
fi

binary=$builddir/obj/$top
stamp=$builddir/command
echo "+ ${build[*]}"

# REUSE
if [[ -x $binary && -f $stamp ]] && [[ "$(cat "$stamp")" == "${options[*]}" ]]; then
  newer=$(sed -e 's/^[^:]*://' -e 's/\\$//' "$builddir"/obj/V"$top"__ver.d 2>/dev/null \
    | tr ' ' '\n' | grep -v '^$' | while read -r source; do
      [[ ! -e $source || $source -nt $binary ]] && echo "$source"
    done | head -1)
  if [[ -z $newer && -f $builddir/obj/V"$top"__ver.d ]]; then
    echo "+ kept $binary"
    exit 0
  fi
fi

rm -f "$stamp"
if ! "${build[@]}" >"$builddir/build.log" 2>&1; then
  cat "$builddir/build.log"
  exit 90
fi
echo "${options[*]}" >"$stamp"

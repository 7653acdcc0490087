#!/usr/bin/env bash
# Usage: list_tops.sh FILELIST BUILD_TOP
# Prints the build top when the list holds it, else every module of the list,
# so lint and elaboration cover the cells before the top level lands.
set -euo pipefail

filelist=$1
build_top=$2

if grep -q "/${build_top}\.v\$" "$filelist"; then
  echo "$build_top"
else
  grep -E '\.v$' "$filelist" | grep -v '^[-+#]' | xargs -n1 basename | sed 's/\.v$//'
fi

#!/usr/bin/env bash
# Usage: run_tests.sh OUTDIR [NAME_REGEX]
set -euo pipefail
exec python3 "$(dirname "$0")/run_tests.py" "$@"

#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# elab.sh : run the synthesis lint and keep its log
# ----------------------------------------------------------------------------
#
# Usage: elab.sh LOG COMMAND...
# Passes only when the tool exits 0 and its log holds no error line.

set -uo pipefail

log=$1
shift

if ! command -v "$1" > /dev/null; then
  echo "elab: $1 is not on PATH" >&2
  exit 1
fi

"$@" > "$log" 2>&1
status=$?

if [[ $status -ne 0 ]] || grep -q '^ERROR' "$log"; then
  grep -E '^(ERROR|Warning)' "$log" | head -40 >&2
  echo "elab: failed (exit $status), log in $log" >&2
  exit 1
fi

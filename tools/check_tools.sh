#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# check_tools.sh : fail when a tool the checks call is missing
# ----------------------------------------------------------------------------

set -uo pipefail

missing=0
for tool in verilator slang poppy gatesyn; do
  if ! command -v "$tool" > /dev/null; then
    echo "ci: $tool is not on PATH" >&2
    missing=1
  fi
done
exit $missing

#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# check_tools.sh : fail when a tool the checks call is missing
# ----------------------------------------------------------------------------

set -uo pipefail

# SymbiYosys starts yosys-abc and yosys-smtbmc for its engines
missing=0
for tool in verilator slang poppy gatesyn \
  sby eqy yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla; do
  if ! command -v "$tool" > /dev/null; then
    echo "ci: $tool is not on PATH" >&2
    missing=1
  fi
done

# The proof scripts read the sources with Yosys's slang frontend
if command -v yosys > /dev/null; then
  probe=$(mktemp --suffix=.sv)
  echo "module probe; endmodule" > "$probe"
  if ! yosys -q -p "read_slang $probe" > /dev/null 2>&1; then
    echo "ci: yosys has no read_slang command" >&2
    missing=1
  fi
  rm -f "$probe"
fi

exit $missing

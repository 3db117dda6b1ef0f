#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# synth.sh : run one synthesis, check its reports, print a summary
# ----------------------------------------------------------------------------
#
# Usage: synth.sh OUT_DIR COMMAND...
# The command is gatesyn with tools/synth.tcl, which writes its reports into
# OUT_DIR. Fails on a tool error, a failed SDC line, registers without a
# clock, a missing report or report line, a clock that the estimate of the
# layout misses, when the word ideal=met is given a path that misses the
# clock in the ideal-clock report too, and, when the word registered= is
# given, any path from an input to the output ports that it names.

set -uo pipefail

out_dir=$1
shift

fail() {
  echo "synth: $*" >&2
  echo "synth: FAILED, log in $out_dir/synth.log" >&2
  exit 1
}

# ============================================================================
# Inputs
# ============================================================================

command -v "$1" > /dev/null || fail "$1 is not on PATH"

registered=
ideal=
for word in "$@"; do
  [[ $word == registered=?* ]] && registered=${word#registered=}
  [[ $word == ideal=met ]] && ideal=met
  if [[ $word == libs=* ]]; then
    for lib in ${word#libs=}; do
      [[ -f $lib ]] || fail "library not found: $lib"
    done
  fi
done

# ============================================================================
# Run
# ============================================================================

rm -rf "$out_dir"
mkdir -p "$out_dir"
log=$out_dir/synth.log

start=$(date +%s)
"$@" > "$log" 2>&1
status=$?
seconds=$(($(date +%s) - start))

[[ $status -eq 0 ]] || {
  grep -E '^(ERROR|Error|Warning)' "$log" | head -20 >&2
  fail "gatesyn exited with $status"
}

# ============================================================================
# Log checks
# ============================================================================

# A constraint line that the tool could not apply is only a warning there
if grep -q 'SDC-002' "$log"; then
  grep 'SDC-002' "$log" | head -10 >&2
  fail "a constraint was not applied"
fi
if grep -q 'SDC-003' "$log"; then
  grep 'SDC-003' "$log" | head -5 >&2
  fail "registers without a clock"
fi
estimate=$(grep -m1 'FLOW-040' "$log") || fail "no result note (FLOW-040) in the log"

# ============================================================================
# Report checks
# ============================================================================

for report in results paths ends cells estimate memories; do
  [[ -s $out_dir/$report.rpt ]] || fail "report $report.rpt is missing or empty"
done
[[ -s $out_dir/netlist.v ]] || fail "netlist.v is missing or empty"

field() {
  local value
  value=$(sed -n -E "s/^$1 +([^ ]+)\$/\\1/p" "$out_dir/results.rpt" | head -1)
  [[ -n $value ]] || fail "results.rpt has no line '$1'"
  echo "$value"
}

cells=$(field cells)
registers=$(field registers)
area=$(field area)
worst=$(field 'worst slack')
total=$(field 'total negative slack')

[[ $worst =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || fail "worst slack is '$worst', no timed path"

endpoint=$(sed -n -E 's/^Endpoint ([^,]+), slack .*/\1/p' "$out_dir/paths.rpt" | head -1)
startpoint=$(sed -n -E 's/^Startpoint ([^,]+),.*/\1/p' "$out_dir/paths.rpt" | head -1)
[[ -n $endpoint && -n $startpoint ]] || fail "paths.rpt has no start or end point"

failing=$(awk '/^Endpoint .*slack -/ { n++ } END { print n + 0 }' "$out_dir/ends.rpt")

# The result note times the netlist with the estimate of the layout that the
# tool closes against: wires of a rough placement and the clock tree. The
# reports above take an ideal clock and wires by fan-out, and read lower on
# paths that the tool has sized down to the clock.
if [[ $estimate =~ met\ with\ ([0-9]+)\ ps ]]; then
  estimate_slack=${BASH_REMATCH[1]}
elif [[ $estimate =~ missed\ by\ ([0-9]+)\ ps ]]; then
  estimate_slack=-${BASH_REMATCH[1]}
else
  fail "no slack in the result note: $estimate"
fi
latest=$(sed -n -E 's/.*FLOW-046\] the latest path runs from ([^ ]+) to ([^;]+);.*/\1 -> \2/p' "$log" | head -1)
[[ -n $latest ]] || fail "no latest path (FLOW-046) in the log"

# ============================================================================
# Outputs driven from flip-flops
# ============================================================================

# outputs.rpt holds a header, the line "paths", then either the timer's
# "no path is found" or one line for each output with a path, and a closing
# line. Any other line fails the check, so a changed format is not read as
# an empty list.
registered_line=
if [[ -n $registered ]]; then
  report=$out_dir/outputs.rpt
  [[ -s $report ]] || fail "report outputs.rpt is missing or empty"
  ports=$(sed -n -E 's/^ports +([0-9]+)$/\1/p' "$report")
  inputs=$(sed -n -E 's/^inputs +([0-9]+)$/\1/p' "$report")
  [[ $ports =~ ^[1-9][0-9]*$ ]] || fail "outputs.rpt names no output port"
  [[ $inputs =~ ^[1-9][0-9]*$ ]] || fail "outputs.rpt names no input port"
  body=$(sed -n '/^paths$/,/^end of paths$/p' "$report")
  [[ $body == paths$'\n'*$'\n''end of paths' ]] || fail "outputs.rpt has no complete list of paths"
  body=$(sed -e '1d' -e '$d' <<< "$body" | sed '/^[[:space:]]*$/d')
  unparsed=$(grep -v -E '^(no path is found|Endpoint [^ ]+, slack [^ ]+, from [^ ]+)$' <<< "$body")
  [[ -z $unparsed ]] || fail "outputs.rpt has a line that is not read: $(head -1 <<< "$unparsed")"
  paths=$(grep -c '^Endpoint ' <<< "$body")
  empty=$(grep -c '^no path is found$' <<< "$body")
  (( paths > 0 || empty == 1 )) || fail "outputs.rpt lists no path and does not say so"
  (( paths == 0 || empty == 0 )) || fail "outputs.rpt lists paths and says there are none"
  registered_line="$paths (of $ports ports $registered)"
fi

# ============================================================================
# Summary
# ============================================================================

printf '%-26s %s\n' \
  "slack, estimate (ps)" "$estimate_slack" \
  "latest path, estimate" "$latest" \
  "slack, ideal clock (ps)" "$worst" \
  "total neg., ideal (ps)" "$total" \
  "failing ends, ideal" "$failing (of the 5000 worst)" \
  "worst path, ideal" "$startpoint -> $endpoint" \
  "cells" "$cells" \
  "registers" "$registers" \
  "area (um2)" "$area" \
  "run time (s)" "$seconds" | tee "$out_dir/summary.txt"
[[ -z $registered_line ]] \
  || printf '%-26s %s\n' "input paths to outputs" "$registered_line" | tee -a "$out_dir/summary.txt"

if [[ -n $registered_line && $paths -gt 0 ]]; then
  grep '^Endpoint ' "$out_dir/outputs.rpt" | head -20 >&2
  fail "$paths outputs that must leave a flip-flop have a path from an input"
fi
if grep -q 'FLOW-042' "$log" || [[ $estimate_slack -lt 0 ]]; then
  fail "the clock is missed by ${estimate_slack#-} ps"
fi
if [[ -n $ideal ]] && { [[ $worst == -* ]] || [[ $failing -ne 0 ]]; }; then
  fail "the ideal-clock report misses the clock: worst slack $worst ps, $failing failing ends"
fi
echo "synth: passed, results in $out_dir"

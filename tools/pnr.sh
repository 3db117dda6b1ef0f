#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# pnr.sh : layout of one synthesized unit, sign-off checks, equivalence
# ----------------------------------------------------------------------------
#
# Usage: pnr.sh NAME=VALUE...
#   out     result folder, which holds synth/ (netlist.v and stages/) already
#   top     unit name
#   params  parameters as NAME=VALUE, parted by commas
#   files   design file list
#   config  the layout settings (config.mk of the flow)
#   libs    standard-cell Liberty files of synthesis
#   macros  every memory macro module of the design
#   cores   cores for the flow and the checker
#   reset   a testbench that runs the routed netlist through reset (optional)
#   budget  wall-clock budget of eqcheck in seconds
#   keep    modules kept whole in synthesis, parted by commas. Each module of
#           the synthesized netlist is then proved against its own RTL, the
#           top with them as boxes, and the routed netlist against the
#           synthesized one.
#
# Runs the OpenROAD flow to its final report with laypnr as the engine, then
# eqcheck on the routed netlist against the RTL. Fails on a flow error, an
# unrouted net, a router DRC violation, negative setup or hold slack at
# either corner, a constraint gap that the sign-off hook counts, a missing
# report or figure, and any equivalence result but a proof. With a reset
# testbench, poppy then runs the routed netlist from unknown values with the
# platform's cell models, and any error fails.
# Prints one summary line and writes it to summary.txt.

set -uo pipefail

declare -A arg=([params]= [macros]= [cores]=2 [reset]= [budget]=7200 [keep]=)
for word in "$@"; do
  [[ $word =~ ^([a-z]+)=(.*)$ ]] || { echo "pnr: word not NAME=VALUE: $word" >&2; exit 2; }
  arg[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
done
for name in out top files config libs; do
  [[ -n ${arg[$name]:-} ]] || { echo "pnr: $name is not given" >&2; exit 2; }
done

out=$(realpath -m "${arg[out]}")
top=${arg[top]}
root=$PWD
files=$(realpath -m "${arg[files]}")
summary=$out/summary.txt
IFS=, read -r -a kept <<< "${arg[keep]}"

fail() {
  echo "pnr: $top: $*" >&2
  printf '%s FAILED: %s\n' "$(basename "$out")" "$*" > "$summary"
  exit 1
}

# ============================================================================
# Inputs
# ============================================================================

LAYPNR=${LAYPNR:-laypnr}
GATESYN=${GATESYN:-gatesyn}
EQCHECK=${EQCHECK:-eqcheck}
POPPY=${POPPY:-poppy}
for tool in "$LAYPNR" "$GATESYN" "$EQCHECK" "$POPPY" yosys; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || fail "no flow in FLOW_HOME (${FLOW_HOME:-unset})"

netlist=$out/synth/netlist.v
stages=$out/synth/stages
[[ -s $netlist ]] || fail "no synthesized netlist in $out/synth"
[[ -d $stages ]] || fail "no synthesis stages in $out/synth"

cell_area=$(sed -n -E 's/^area +([0-9.]+)$/\1/p' "$out/synth/results.rpt" | head -1)
[[ -n $cell_area ]] || fail "no area in the synthesis results"

# Macros are taken from the cells of the netlist
used_macros=()
for macro in ${arg[macros]}; do
  grep -qE "^[[:space:]]*$macro[[:space:]]" "$netlist" && used_macros+=("$macro")
done

# ============================================================================
# Layout
# ============================================================================

flow=$out/flow
rm -rf "$flow" "$out/eq" "$summary" "$out"/equiv*
mkdir -p "$flow"
start=$(date +%s)


(
  cd "$flow" &&
  make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$(realpath "$root/${arg[config]}")" \
    WORK_HOME="$flow" \
    DESIGN_NAME="$top" \
    SYNTH_NETLIST_FILES="$netlist" \
    MACROS="${used_macros[*]}" \
    CELL_AREA="$cell_area" \
    OPENROAD_EXE="$(command -v "$LAYPNR")" \
    NUM_CORES="${arg[cores]}" \
    finish
) > "$flow/flow.log" 2>&1
status=$?
flow_seconds=$(($(date +%s) - start))

logs=$flow/logs/asap7/$top/base
reports=$flow/reports/asap7/$top/base
results=$flow/results/asap7/$top/base

if [[ $status -ne 0 ]]; then
  grep -hE '^\[?(ERROR|Error)|Error [0-9]+' "$flow/flow.log" "$logs"/*.log 2>/dev/null | head -10 >&2
  fail "the flow stopped (exit $status), log in $flow/flow.log"
fi

# ============================================================================
# Sign-off figures
# ============================================================================

signoff=$reports/signoff.txt
[[ -s $signoff ]] || fail "no signoff.txt from the final report"

# Without extraction the final report times estimated wires
[[ -s $results/6_final.spef ]] || fail "no extracted parasitics 6_final.spef"
grep -q 'OpenRCX is not enabled' "$logs/6_report.log" 2> /dev/null &&
  fail "the final report ran without extraction"

# Each figure must be there once and read as its kind: a count, a flag or a
# number, and the file holds nothing else
keys=(setup_slack_WC setup_slack_BC hold_slack_WC hold_slack_BC constraint_gaps
  unrouted_nets routed cells area)
odd=$(awk 'NF != 2 { print; exit }' "$signoff")
[[ -z $odd ]] || fail "signoff.txt line is not NAME VALUE: $odd"
[[ $(awk '{ print $1 }' "$signoff" | sort | tr '\n' ' ') == "$(printf '%s\n' "${keys[@]}" | sort | tr '\n' ' ')" ]] ||
  fail "signoff.txt does not hold exactly the figures ${keys[*]}"
declare -A fig
for key in "${keys[@]}"; do
  fig[$key]=$(awk -v key="$key" '$1 == key { print $2 }' "$signoff")
done
for key in constraint_gaps unrouted_nets cells; do
  [[ ${fig[$key]} =~ ^[0-9]+$ ]] || fail "$key '${fig[$key]}' is not a count"
done
[[ ${fig[routed]} =~ ^[01]$ ]] || fail "routed '${fig[routed]}' is not 0 or 1"
for key in setup_slack_WC setup_slack_BC hold_slack_WC hold_slack_BC area; do
  [[ ${fig[$key]} =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || fail "$key '${fig[$key]}' is not a number"
done
setup_wc=${fig[setup_slack_WC]}
setup_bc=${fig[setup_slack_BC]}
hold_wc=${fig[hold_slack_WC]}
hold_bc=${fig[hold_slack_BC]}
gaps=${fig[constraint_gaps]}
unrouted=${fig[unrouted_nets]}
routed=${fig[routed]}
cells=${fig[cells]}
area=${fig[area]}

# The router's last count of violations, and its report, must agree
route_log=$logs/5_2_route.log
[[ -s $route_log ]] || fail "no router log"
drc_log=$(sed -n -E 's/.*Number of violations = ([0-9]+).*/\1/p' "$route_log" | tail -1)
[[ -n $drc_log ]] || fail "no violation count in the router log"
drc_report=$reports/5_route_drc.rpt
drc_file=0
[[ -f $drc_report ]] && drc_file=$(grep -c '^violation type' "$drc_report")
drc=$((drc_log > drc_file ? drc_log : drc_file))

final_netlist=$results/6_final.v
[[ -s $final_netlist ]] || fail "no routed netlist 6_final.v"
for module in "${kept[@]}"; do
  grep -qE "^module $module[ (]" "$netlist" ||
    fail "the synthesized netlist holds no module $module"
done

# ============================================================================
# Equivalence
# ============================================================================

# $1 a netlist, $2 the module to print, or empty for every module but those
# named in $3. An attribute line before a module goes with it.
module_text() {
  awk -v pick="$2" -v drop="$3" '
    BEGIN { n = split(drop, names, " "); for (k = 1; k <= n; k++) dropped[names[k]] = 1 }
    /^\(\*.*\*\)$/ { held = $0; next }
    /^module / { name = $2; sub(/\(.*/, "", name)
                 on = (pick != "") ? (name == pick) : !(name in dropped)
                 if (on && held != "") print held }
    on { print }
    /^endmodule/ { on = 0 }
    { held = "" }' "$1"
}

params=()
IFS=, read -r -a param_list <<< "${arg[params]}"
for param in "${param_list[@]}"; do
  [[ -n $param ]] && params+=(-G "$param")
done

# The sources of a file list, nested lists included, relative to the root
list_sources() {
  local line
  while IFS= read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    if [[ $line =~ ^-f[[:space:]]+(.+)$ ]]; then
      list_sources "$root/${BASH_REMATCH[1]}"
    elif [[ -n $line && $line != [-+]* ]]; then
      echo "$root/$line"
    fi
  done < "$1"
}

# The -G words for a kept module $1: the unit's parameters whose names the
# module declares in its header. A kept module takes them by name, as the
# chirp buffer passes its build parameters to its parts, so that a run with
# PARAMS proves each part at the values that synthesis gave it. A part that
# received other values would not be proved equal to this reference.
module_params() {
  local module=$1 source header param name
  source=$(list_sources "$files" | xargs grep -lE "^[[:space:]]*module[[:space:]]+$module\b" \
    2> /dev/null | head -1)
  [[ -n $source ]] || return 0
  header=$(awk -v m="$module" '
    $0 ~ "^[[:space:]]*module[[:space:]]+" m "([^A-Za-z0-9_]|$)" { on = 1 }
    on { print }
    on && /\)[[:space:]]*\(/ { exit }
    on && /\);/ { exit }' "$source")
  for param in "${param_list[@]}"; do
    name=${param%%=*}
    [[ -n $name ]] || continue
    grep -qE "parameter[[:space:]]+([A-Za-z_]+[[:space:]]+)*$name[[:space:]]*=" <<< "$header" &&
      echo "-G $param"
  done
}

# The macros stay black boxes on both sides. Their Liberty cells are not
# read, since eqcheck refuses a box of the reference that shadows a cell.
libraries=""
for lib in ${arg[libs]}; do
  libraries+="'$lib', "
done

# Prints proved, differ, undecided or refused(N) for the job $1
verdict() {
  local status
  (cd "$out" && "$EQCHECK" --config "$1.yaml") > "$out/$1.out" 2>&1
  status=$?
  case $status in
    0) echo proved ;;
    1) echo differ ;;
    2) echo undecided ;;
    *) echo "refused($status)" ;;
  esac
}

# One proof against the RTL: $1 job name, $2 module, $3 folder under eq/ with
# net.v, then further words of gatesyn ref
prove() {
  local job=$1 module=$2 dir=$3
  shift 3
  local boxes=()
  for macro in ${arg[macros]}; do
    boxes+=(--blackbox "$macro")
  done
  "$GATESYN" ref --top "$module" "${boxes[@]}" "$@" \
    --findings "$dir/ref.findings" -o "$dir/ref.v" -f "$files" \
    > "$dir/ref.log" 2>&1 || { echo "refused(ref)"; return; }
  [[ -f $dir/ref.v.boxes ]] || : > "$dir/ref.v.boxes"

  # The stages name the macros as cells without a module, and eqcheck then
  # leaves the whole ladder out. Each stage of a copy gets the port modules
  # of the boxes, which the hints need only to parse, since nothing in them
  # is believed.
  local hints=synth/stages
  if grep -q '^module' "$dir/ref.v.boxes"; then
    hints=${dir#"$out"/}/stages
    cp -r "$stages" "$dir/stages" || { echo "refused(stages)"; return; }
    while IFS= read -r -d '' stage; do
      case $stage in
        *.v) cat "$dir/ref.v.boxes" >> "$stage" ;;
        *.v.gz) { gzip -dc "$stage" && cat "$dir/ref.v.boxes"; } | gzip > "$stage.new" &&
          mv "$stage.new" "$stage" ;;
      esac || { echo "refused(stages)"; return; }
    done < <(find "$dir/stages" -type f \( -name '*.v' -o -name '*.v.gz' \) -print0)
  fi

  # An x of the reference may take any value only where the findings name one
  local golden_x=free
  grep -qE '^(x|undriven|full_case|parallel_case)\b' "$dir/ref.findings" && golden_x=dont_care

  local rel=${dir#"$out"/}
  cat > "$out/$job.yaml" <<JOB
input_paths:
  - ['$rel/ref.v', '$rel/ref.v.boxes']
  - ['$rel/net.v', '$rel/ref.v.boxes']
verilog_design1_top: '$module'
verilog_design2_top: '$module'
liberty_files: [${libraries%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['$hints']
threads: ${arg[cores]}
budget_wall_s: ${arg[budget]}
report_json: '$job.json'
log_file: '$job.log'
JOB

  verdict "$job"
}

# The checker refuses inputs in its working folder, so they lie in eq/
eq=$out/eq
mkdir -p "$eq"
start=$(date +%s)
if [[ ${#kept[@]} -eq 0 ]]; then
  module_text "$final_netlist" "" "" > "$eq/net.v"
  equiv=$(prove equiv "$top" "$eq" "${params[@]}")
else
  # The synthesized netlist, module by module, against the RTL, the top
  # with the kept modules as boxes on both sides
  top_boxes=()
  for module in "${kept[@]}"; do
    top_boxes+=(--blackbox "$module")
  done
  module_text "$netlist" "" "${kept[*]}" > "$eq/net.v"
  equiv=$(prove equiv "$top" "$eq" "${params[@]}" "${top_boxes[@]}")
  parts="$top $equiv"
  for module in "${kept[@]}"; do
    mkdir -p "$eq/$module"
    module_text "$netlist" "$module" "" > "$eq/$module/net.v"
    # shellcheck disable=SC2046
    result=$(prove "equiv_$module" "$module" "$eq/$module" $(module_params "$module"))
    parts+=", $module $result"
    [[ $equiv == proved ]] && equiv=$result
  done

  # The routed netlist against the synthesized one, the macros as boxes
  mkdir -p "$eq/routed"
  cp "$netlist" "$eq/routed/golden.v"
  module_text "$final_netlist" "" "" > "$eq/routed/net.v"
  module_text "$eq/ref.v.boxes" "" "${kept[*]}" > "$eq/routed/boxes.v"
  cat > "$out/equiv_routed.yaml" <<JOB
input_paths:
  - ['eq/routed/golden.v', 'eq/routed/boxes.v']
  - ['eq/routed/net.v', 'eq/routed/boxes.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libraries%, }]
mode: replace
clock: ['clk']
threads: ${arg[cores]}
budget_wall_s: ${arg[budget]}
report_json: 'equiv_routed.json'
log_file: 'equiv_routed.log'
JOB
  result=$(verdict equiv_routed)
  parts+=", routed against synthesized $result"
  [[ $equiv == proved ]] && equiv=$result
  echo "$top equivalence in parts: $parts" > "$out/equiv_parts.txt"
fi
equiv_seconds=$(($(date +%s) - start))

# ============================================================================
# Reset from unknown values
# ============================================================================

# The functional cell models of the platform, with the timing checks off.
# Their flip-flops start unknown, as the simulator's four states give.
reset=none
if [[ -n ${arg[reset]} ]]; then
  models=$FLOW_HOME/platforms/asap7/verilog/stdcell
  cell_models=("$models"/asap7sc7p5t_*_RVT_TT_*.v "$models/empty.v")
  [[ -f ${cell_models[0]} ]] || fail "no cell models in $models"
  testbench=$(realpath "$root/${arg[reset]}")
  bench=$(basename "$testbench" .sv)
  mkdir -p "$out/reset"
  (cd "$out/reset" && "$POPPY" sim -nospecify "$testbench" "$final_netlist" "${cell_models[@]}" \
    --top "$bench" --seed 1) > "$out/reset/sim.log" 2>&1
  reset_status=$?
  if [[ $reset_status -eq 0 ]] && grep -q '^TEST PASSED' "$out/reset/sim.log" &&
    ! grep -qE '^(ERROR|FATAL):' "$out/reset/sim.log"; then
    reset=known
  else
    reset=unknown
  fi
fi

# ============================================================================
# Summary
# ============================================================================

name=$(basename "$out")
line=$(printf '%s cells %s area %s setup WC %s BC %s hold WC %s BC %s gaps %s unrouted %s drc %s equiv %s reset %s flow %ss equiv %ss' \
  "$name" "$cells" "$area" "$setup_wc" "$setup_bc" "$hold_wc" "$hold_bc" "$gaps" "$unrouted" "$drc" \
  "$equiv" "$reset" "$flow_seconds" "$equiv_seconds")

# A sign is negative even where the value rounds to zero
negative() {
  [[ $1 == -* ]]
}

problems=()
[[ $gaps -eq 0 ]] || problems+=("constraint gaps, lists in $reports/signoff_constraints.rpt and signoff_port_delays.rpt")
[[ $unrouted -eq 0 && $routed -eq 1 ]] || problems+=("unrouted nets")
[[ $drc -eq 0 ]] || problems+=("router DRC violations")
if negative "$setup_wc" || negative "$setup_bc"; then
  problems+=("negative setup slack")
fi
if negative "$hold_wc" || negative "$hold_bc"; then
  problems+=("negative hold slack")
fi
[[ $equiv == proved ]] || problems+=("equivalence $equiv")
[[ $reset != unknown ]] || problems+=("unknown controls after reset, log in $out/reset/sim.log")

# A passed unit keeps its final results only, since the stage databases of
# every unit of make pnr together outgrew the disk
if [[ ${#problems[@]} -eq 0 ]]; then
  find "$results" -maxdepth 1 -type f \( -name '[1-5]_*.odb' -o -name '6_1_*' -o -name '6_final.def' \) \
    -delete || fail "the stage results could not be removed"
  echo "$line PASS" | tee "$summary"
else
  echo "$line FAIL ($(IFS=,; echo "${problems[*]}"))" | tee "$summary"
  exit 1
fi

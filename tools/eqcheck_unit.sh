#!/usr/bin/env bash
# =============================================================================
# eqcheck_unit.sh : equivalence of one synthesized unit with its RTL
# =============================================================================
# usage: eqcheck_unit.sh TOP FILE_LIST NETLIST MODULES STAGES WORK BUDGET_S CLOCKS
#                        BOXES -- LIBERTY..
# MODULES is "all" for the whole netlist file or "top" for the module TOP
# alone. The modules named in BOXES are black boxes on both sides. STAGES and
# BOXES may be "-" for none.
#
# With GATE_MODULE=NAME=FILE the golden takes module NAME from the netlist FILE
# in place of its RTL, for a netlist built again from FILE. FILE must be proved
# against the RTL by another call. PROOF_NAME names the result line.
set -uo pipefail

top=$1 file_list=$2 netlist=$3 modules=$4 stages=$5 work=$6 budget=$7 clocks=$8 boxes=$9
shift 9
[[ ${1:-} == -- ]] && shift
libs=("$@")
name=${PROOF_NAME:-$top}
start=$SECONDS
gate_module=${GATE_MODULE:-}
gate_module=${gate_module%%=*}
gate_file=${GATE_MODULE:-}
gate_file=${gate_file#*=}

fail() {
  echo "eqcheck $name: FAIL ($1, $((SECONDS - start)) s)"
  exit 1
}

for input in "$file_list" "$netlist" "${libs[@]}" ${GATE_MODULE:+"$gate_file"}; do
  [[ -e $input ]] || fail "missing input $input"
done
[[ $stages == - || -e $stages/hints.lec ]] || fail "missing stages $stages"

# The checker refuses inputs in its working folder and paths through links, so
# the inputs are copied one folder below a real working folder.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")

# one module of a netlist file
module_text() {
  awk -v top="$1" '$1 == "module" && ($2 == top || index($2, top "(") == 1) {on = 1}
    on {print} on && /^endmodule/ {on = 0}' "$2"
}

if [[ $modules == all ]]; then
  cp "$netlist" "$work/in/net.v"
else
  module_text "$top" "$netlist" > "$work/in/net.v"
fi
grep -Eq "^module $top ?\(" "$work/in/net.v" || fail "no module $top in $netlist"
[[ $stages == - ]] || cp -r "$stages" "$work/in/st"
if [[ -n ${GATE_MODULE:-} ]]; then
  module_text "$gate_module" "$gate_file" > "$work/in/gate.v"
  grep -Eq "^module $gate_module ?\(" "$work/in/gate.v" ||
    fail "no module $gate_module in $gate_file"
fi

# reference of TOP, or of the gate module's level for the boxes below it
reference() {
  local ref_top=$1 out=$2 log=$3 findings=$4 list=$5
  local ref_args=(--top "$ref_top" -o "$out" --findings "$findings")
  if [[ $boxes != - ]]; then
    for box in $boxes; do
      ref_args+=(--blackbox "$box")
    done
  fi
  [[ -n ${GATE_MODULE:-} && $ref_top != "$gate_module" ]] && ref_args+=(--blackbox "$gate_module")
  # The Liberty files name the RAM macros, which the RTL instances as cells.
  for lib in "${libs[@]}"; do
    ref_args+=(--lib "$lib")
  done
  for port in ${REMOVED_PORTS:-}; do
    ref_args+=(--remove-port "$port")
  done
  gatesyn ref "${ref_args[@]}" -f "$list" > "$log" 2>&1 ||
    fail "reference not written, see $log"
  [[ -f $out && -f $out.boxes ]] || fail "reference not written"
  if grep -q '^stop' "$findings"; then
    fail "reference stopped: $(grep -m1 '^stop' "$findings")"
  fi
}

reference "$top" "$work/in/ref.v" "$work/ref.log" "$work/in/findings.txt" "$file_list"
golden="'in/ref.v', "
boxes_file=in/ref.v.boxes
coarse=true
if [[ -n ${GATE_MODULE:-} && $gate_module == "$top" ]]; then
  golden="'in/gate.v', "
  coarse=false
elif [[ -n ${GATE_MODULE:-} ]]; then
  # The gate module's own box is replaced by its netlist, which brings the
  # boxes below it. Its reference is read without the list's parameters, which
  # only the top takes.
  grep -v '^-G' "$file_list" > "$work/gate_list.f"
  reference "$gate_module" "$work/in/gate_ref.v" "$work/gate_ref.log" "$work/gate_findings.txt" \
    "$work/gate_list.f"
  awk -v name="$gate_module" '/^\(\* blackbox \*\)$/ {held = $0; next}
    $1 == "module" {skip = ($2 == name || index($2, name "(") == 1)
      if (!skip && held != "") print held}
    !skip {print} /^endmodule/ {skip = 0} {held = ""}' "$work/in/ref.v.boxes" > "$work/in/boxes.v"
  grep -v '^/\*' "$work/in/gate_ref.v.boxes" >> "$work/in/boxes.v"
  golden="'in/ref.v', 'in/gate.v', "
  boxes_file=in/boxes.v
fi

# job
mapfile -t physical < <(grep -Eo '^ *(FILLER|TAPCELL|DECAP)[A-Za-z0-9_]*_ASAP7_[A-Za-z0-9_]+ ' \
  "$work/in/net.v" | tr -d ' ' | sort -u)
read -r -a clock_list <<< "$clocks"
{
  echo "input_paths:"
  echo "  - [$golden'$boxes_file']"
  echo "  - ['in/net.v', '$boxes_file']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  first=1
  for lib in "${libs[@]}"; do
    ((first)) || printf ", "
    printf "'%s'" "$(realpath "$lib")"
    first=0
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: $coarse"
  printf "clock: ["
  first=1
  for clock in "${clock_list[@]}"; do
    ((first)) || printf ", "
    printf "'%s'" "$clock"
    first=0
  done
  echo "]"
  # With two clocks the pulse and crossing guard cannot hold, so it is off and
  # crossings between the clocks are not checked.
  ((${#clock_list[@]} > 1)) && echo "control_rule: off"
  [[ $stages == - ]] || echo "hints: ['in/st']"
  # Filler, tap and decap cells of a layout have no function and no Liberty
  # entry, so they are dropped.
  ((${#physical[@]})) && echo "ignored_cells: [$(printf "'%s', " "${physical[@]}" | sed 's/, $//')]"
  echo "budget_wall_s: $budget"
  echo "threads: ${NPROC:-1}"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
} > "$work/job.yaml"

# proof
(cd "$work" && eqcheck --config job.yaml > eqcheck.out 2>&1)
status=$?
verdict=$(grep -m1 -o 'Verdict: [A-Z-]*' "$work/eqcheck.out" | sed 's/^Verdict: //')
box_count=$(grep -m1 -o 'boxes, compared at their pins alone: [0-9]*' "$work/eqcheck.out" |
  grep -o '[0-9]*$')
# cells of one module, which a whole file would count once per module text
size=
if [[ $modules != all ]]; then
  size="$(grep -Ec '^ +[A-Za-z0-9_]+_ASAP7_[A-Za-z0-9_]+ ' "$work/in/net.v") cells, "
fi
if ((status == 0)) && [[ $verdict == EQUIVALENT ]]; then
  echo "eqcheck $name: PASS (${size}${box_count:-0} boxes, $((SECONDS - start)) s)"
  exit 0
fi
fail "exit $status, ${verdict:-no verdict}, see $work/eqcheck.out"

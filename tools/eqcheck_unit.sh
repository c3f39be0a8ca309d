#!/usr/bin/env bash
# =============================================================================
# eqcheck_unit.sh : equivalence of one synthesized unit with its RTL
# =============================================================================
# usage: eqcheck_unit.sh TOP FILE_LIST NETLIST MODULES STAGES WORK BUDGET_S CLOCKS
#                        BOXES -- LIBERTY..
# MODULES is "all" for the whole netlist file or "top" for the module TOP
# alone. The modules named in BOXES are black boxes on both sides. STAGES and
# BOXES may be "-" for none.
set -uo pipefail

top=$1 file_list=$2 netlist=$3 modules=$4 stages=$5 work=$6 budget=$7 clocks=$8 boxes=$9
shift 9
[[ ${1:-} == -- ]] && shift
libs=("$@")
name=$top
start=$SECONDS

fail() {
  echo "eqcheck $name: FAIL ($1, $((SECONDS - start)) s)"
  exit 1
}

for input in "$file_list" "$netlist" "${libs[@]}"; do
  [[ -e $input ]] || fail "missing input $input"
done
[[ $stages == - || -e $stages/hints.lec ]] || fail "missing stages $stages"

# The checker refuses inputs in its working folder and paths through links, so
# the inputs are copied one folder below a real working folder.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
if [[ $modules == all ]]; then
  cp "$netlist" "$work/in/net.v"
else
  awk -v top="$top" '$1 == "module" && ($2 == top || index($2, top "(") == 1) {on = 1}
    on {print} on && /^endmodule/ {on = 0}' "$netlist" > "$work/in/net.v"
fi
grep -Eq "^module $top ?\(" "$work/in/net.v" || fail "no module $top in $netlist"
[[ $stages == - ]] || cp -r "$stages" "$work/in/st"

# reference
ref_args=(--top "$top" -o "$work/in/ref.v" --findings "$work/in/findings.txt")
if [[ $boxes != - ]]; then
  for box in $boxes; do
    ref_args+=(--blackbox "$box")
  done
fi
# The Liberty files name the RAM macros, which the RTL instances as cells.
for lib in "${libs[@]}"; do
  ref_args+=(--lib "$lib")
done
for port in ${REMOVED_PORTS:-}; do
  ref_args+=(--remove-port "$port")
done
gatesyn ref "${ref_args[@]}" -f "$file_list" > "$work/ref.log" 2>&1 ||
  fail "reference not written, see $work/ref.log"
[[ -f $work/in/ref.v && -f $work/in/ref.v.boxes ]] || fail "reference not written"
if grep -q '^stop' "$work/in/findings.txt"; then
  fail "reference stopped: $(grep -m1 '^stop' "$work/in/findings.txt")"
fi

# job
mapfile -t physical < <(grep -Eo '^ *(FILLER|TAPCELL|DECAP)[A-Za-z0-9_]*_ASAP7_[A-Za-z0-9_]+ ' \
  "$work/in/net.v" | tr -d ' ' | sort -u)
read -r -a clock_list <<< "$clocks"
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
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
  echo "coarse_cells: true"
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

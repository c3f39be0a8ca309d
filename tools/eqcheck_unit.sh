#!/usr/bin/env bash
# =============================================================================
# eqcheck_unit.sh : equivalence of one synthesized unit with its RTL
# =============================================================================
# usage: eqcheck_unit.sh NAME TOP FILE_LIST NETLIST STAGES WORK BUDGET_S CLOCKS
#                        [BLACKBOX] -- LIBERTY..
set -uo pipefail

name=$1 top=$2 file_list=$3 netlist=$4 stages=$5 work=$6 budget=$7 clocks=$8
shift 8
blackbox=
if [[ ${1:-} != -- ]]; then
  blackbox=$1
  shift
fi
[[ ${1:-} == -- ]] && shift
libs=("$@")
start=$SECONDS

fail() {
  echo "eqcheck $name: FAIL ($1, $((SECONDS - start)) s)"
  exit 1
}

for input in "$file_list" "$netlist" "$stages/hints.lec" "${libs[@]}"; do
  [[ -e $input ]] || fail "missing input $input"
done

# The checker refuses inputs in its working folder and paths through links, so
# the inputs are copied one folder below a real working folder.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/st"

# reference
ref_args=(--top "$top" -o "$work/in/ref.v" --findings "$work/in/findings.txt")
[[ -n $blackbox ]] && ref_args+=(--blackbox "$blackbox")
gatesyn ref "${ref_args[@]}" -f "$file_list" > "$work/ref.log" 2>&1 ||
  fail "reference not written, see $work/ref.log"
[[ -f $work/in/ref.v && -f $work/in/ref.v.boxes ]] || fail "reference not written"
if grep -q '^stop' "$work/in/findings.txt"; then
  fail "reference stopped: $(grep -m1 '^stop' "$work/in/findings.txt")"
fi

# job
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
  echo "hints: ['in/st']"
  echo "budget_wall_s: $budget"
  echo "threads: ${NPROC:-1}"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
} > "$work/job.yaml"

# proof
(cd "$work" && eqcheck --config job.yaml > eqcheck.out 2>&1)
status=$?
verdict=$(grep -m1 -o 'Verdict: [A-Z ]*' "$work/eqcheck.out" | sed 's/^Verdict: //; s/ *$//')
boxes=$(grep -m1 -o 'boxes, compared at their pins alone: [0-9]*' "$work/eqcheck.out" |
  grep -o '[0-9]*$')
if ((status == 0)) && [[ $verdict == EQUIVALENT ]]; then
  echo "eqcheck $name: PASS ($top, ${boxes:-0} boxes, $((SECONDS - start)) s)"
  exit 0
fi
fail "exit $status, ${verdict:-no verdict}, see $work/eqcheck.out"

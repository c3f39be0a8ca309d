#!/usr/bin/env bash
# =============================================================================
# run.sh : run each mutant against its catching test
# =============================================================================
# usage: run.sh [BUILD_DIR] [ID...]
set -euo pipefail
cd "$(dirname "$0")/../.."
unset MAKEFLAGS MFLAGS MAKELEVEL

root=$PWD build=${1:-build/mutants}
shift $(($# > 0 ? 1 : 0))
mkdir -p "$build" && build=$(cd "$build" && pwd)
parallel=${MUTANT_JOBS:-${NPROC:-$(nproc)}}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
test_list=${MUTANT_TESTS:-dv/tests.list}
enabled=" $(sed 's/#.*//' "${MUTANT_ENABLED:-dv/mutants/enabled.txt}" | xargs echo) "
export BUILD_TIMEOUT=${BUILD_TIMEOUT:-2400}
PROOF_TIMEOUT=${PROOF_TIMEOUT:-900}

# A simulator run stops at its first error, and the Verilator builds share one
# copy of the run-time library, that of the test run when RUNTIME_CACHE names it.
[[ -z ${SIM_RUN:-} ]] || export SIM_RUN="$SIM_RUN ${SIM_MUTANT_OPTS:-}"
runtime=${RUNTIME_CACHE:-$build/runtime}
mkdir -p "$runtime" && RUNTIME_CACHE=$(cd "$runtime" && pwd) && export RUNTIME_CACHE

# rows asked for, and a row for every enabled unit
mapfile -t rows < <(awk -F '\t' -v ids=" $* " 'NR > 1 && (ids == "  " || index(ids, " " $1 " "))' \
  "$table")
names=("$@")
(($# > 0)) || read -r -a names <<< "$enabled"
for name in "${names[@]}"; do
  grep -Eq "^$name"$'\t|\t'"$name"$'\t' "$table" || { echo "mutants: no row for $name"; exit 2; }
done

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
# The tree is a copy of rtl/ with the rest of the repository linked. The old
# text is found without its white space, nearest the recorded line.
run() {
  local dir=$build/$1 test=$2 unit=${3:-} entry result code=0 verdict
  rm -rf "$dir" && mkdir -p "$dir/tree" && cp -r rtl "$dir/tree/rtl"
  for entry in * .[!.]*; do
    [[ ! -e $entry || $entry =~ ^(rtl|build|\.git)$ ]] || ln -s "$root/$entry" "$dir/tree/"
  done
  if [[ -n $unit ]] && ! OLD=$5 NEW=$6 awk -v near="$4" 'function bare(text) {
        gsub(/[ \t\r]/, "", text); return text }
      { text[NR] = $0; distance = NR - near; if (distance < 0) distance = -distance }
      bare($0) == bare(ENVIRON["OLD"]) && (!found || distance < best) {
        found = NR; best = distance }
      END { if (!found) exit 3
        match(text[found], /^[ \t]*/); text[found] = substr(text[found], 1, RLENGTH) ENVIRON["NEW"]
        for (i = 1; i <= NR; i++) print text[i] }' "rtl/$unit" > "$dir/mutated.v"; then
    echo "line gone" > "$dir/verdict" && return
  fi
  [[ -z $unit ]] || cp "$dir/mutated.v" "$dir/tree/rtl/$unit"

  # proof, with gold/ the product and gate/ the mutated tree
  if [[ $test == eqy:* ]]; then
    [[ -f ${test#eqy:} ]] || { echo "no verdict: no proof file ${test#eqy:}" > "$dir/verdict" && return; }
    ln -s "$root" "$dir/gold" && ln -s tree "$dir/gate"
    (cd "$dir" && timeout "$PROOF_TIMEOUT" eqy -j "$cores" -f -d eqy "$root/${test#eqy:}" \
      > proof.log 2>&1) || code=$?
    verdict="no verdict: proof ended without a result, exit status $code"
    [[ ! -f $dir/eqy/FAIL ]] || verdict="not equivalent"
    ((code != 124)) || verdict="no verdict: proof stopped after $PROOF_TIMEOUT s"
    ((code != 0)) || [[ ! -f $dir/eqy/PASS ]] || verdict=equivalent

  # test, alone from a list of its own; a build error, a wall-clock time-out
  # or a crash is no verdict, and the testbench's watchdog is a kill. The
  # top-level testbench ends the run at its first error (+STOP_ERRORS=1).
  elif ! awk -v name="$test" '$1 == name {
      $6 = ($6 == "-" ? "" : $6 ",") "+STOP_ERRORS=1"; print; found = 1 }
      END {exit !found}' "$test_list" > "$dir/tests.list"; then
    verdict="no verdict: $test is not in $test_list"
  else
    TEST_ROOT=$dir/tree NPROC=$cores dv/run_tests.sh "$dir/tests.list" "$dir/out" \
      > "$dir/run.log" 2>&1 || true
    result=$(cat "$dir/out/test/result/$test" 2> /dev/null || echo "no result, see $dir/run.log")
    verdict="no verdict: $result" code=${result#fail: exit status }
    case $result in
      pass*) verdict=survived ;;
      "fail: build failed"* | "fail: timed out"* | "fail: no simulator"*) ;;
      "fail: exit status "*) ((${code%% *} >= 128)) || verdict=killed ;;
      fail*) verdict=killed ;;
    esac
  fi
  echo "$verdict" > "$dir/verdict"
}

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# Each catching test also runs once unmutated, unless MUTANT_BASELINE names the
# result folder of a test run of the same tree. The cores are shared out when
# fewer runs than jobs are due.
baseline=${MUTANT_BASELINE:-}
due=() seen=" "
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit line class op old new test state <<< "$row"
  [[ $state != left* && $test != "none yet" ]] || continue
  if [[ $test != eqy:* && $seen != *" $test "* ]]; then
    seen+="$test "
    if [[ -n $baseline && -f $baseline/$test ]]; then
      mkdir -p "$build/unmutated.$test"
      case $(cat "$baseline/$test") in
        pass*) echo survived ;;
        fail:\ build* | fail:\ timed* | fail:\ no\ simulator*) echo "no verdict: test run failed" ;;
        *) echo killed ;;
      esac > "$build/unmutated.$test/verdict"
    else
      printf -v entry '%s\t' "unmutated.$test" "$test" && due+=("$entry")
    fi
  fi
  printf -v entry '%s\t' "$id" "$test" "${unit#rtl/}" "$line" "$old" "$new"
  due+=("$entry")
done
runs=$((${#due[@]} > 0 ? ${#due[@]} : 1))
cores=$((${NPROC:-$(nproc)} / (runs < parallel ? runs : parallel)))
cores=$((cores > 0 ? cores : 1)) start=$SECONDS
for entry in "${due[@]}"; do
  while (($(jobs -rp | wc -l) >= parallel)); do wait -n || true; done
  IFS=$'\t' read -r -a fields <<< "$entry"
  run "${fields[@]}" &
done
wait

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
# A mutant counts only when its test passes on the unmutated RTL.
declare -A count=([killed]=0 [equivalent]=0 [survived]=0 [open]=0 [left]=0)
failing=0
waived=$(printf '%s\n' "${rows[@]}" | awk -F '\t' '$9 ~ /^waived/' | wc -l)
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit line class op old new test state <<< "$row"
  verdict=$(cat "$build/$id/verdict" 2> /dev/null || echo "no verdict: no result")
  [[ $test != "none yet" ]] || verdict="no verdict: no catching test yet"
  [[ $state != left* ]] || verdict=$state
  if [[ ! $verdict =~ ^(left|line\ gone) && $test != "none yet" && $test != eqy:* ]]; then
    base=$(cat "$build/unmutated.$test/verdict" 2> /dev/null || echo "no result")
    [[ $base != killed ]] || verdict="no verdict: $test fails on the unmutated RTL"
    [[ $base =~ ^(killed|survived)$ ]] ||
      verdict="no verdict: unmutated run of $test, ${base#no verdict: }"
  fi
  case $verdict in
    killed | equivalent | survived) kind=$verdict ;;
    "not equivalent") kind=survived ;;
    left*) kind=left ;;
    *) kind=open ;;
  esac
  count[$kind]=$((count[$kind] + 1))
  note=", unit not enabled"
  if [[ $enabled == *" $unit "* && $verdict == survived && $state =~ ^(equivalent|waived) ]]; then
    note=", $state"
  elif [[ $enabled == *" $unit "* ]]; then
    note=
    [[ $verdict =~ ^(killed|equivalent|left) ]] ||
      note=", fails the target" failing=$((failing + 1))
  fi
  printf '%-4s %-28s %-8s %-12s %-30s %s%s\n' "$id" "$unit:$line" "$class" "$op" "$test" "$verdict" \
    "$note"
done

if ((waived > 2)); then
  echo "mutants: $waived rows are waived, and at most two may be"
  failing=$((failing + 1))
fi
echo "mutants: ${#rows[@]} rows in $((SECONDS - start)) s, ${count[open]} without a verdict," \
  "logs in $build"
echo "${count[killed]} killed, ${count[equivalent]} equivalent, ${count[survived]} survived"
((failing == 0))

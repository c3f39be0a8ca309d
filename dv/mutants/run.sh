#!/usr/bin/env bash
# =============================================================================
# run.sh : run each mutant against its catching test
# =============================================================================
# usage: run.sh [BUILD_DIR] [ID...]
set -euo pipefail
cd "$(dirname "$0")/../.."
unset MAKEFLAGS MFLAGS MAKELEVEL

root=$PWD
mkdir -p "${1:-build/mutants}"
build=$(cd "${1:-build/mutants}" && pwd)
shift $(($# > 0 ? 1 : 0))
parallel=${MUTANT_JOBS:-${NPROC:-$(nproc)}}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
test_list=${MUTANT_TESTS:-dv/tests.list}
enabled_list=${MUTANT_ENABLED:-dv/mutants/enabled.txt}

declare -a ids=() units=() lines=() classes=() ops=() olds=() news=() tests=() states=()
declare -A wanted=() enabled=() baselines=()
for id in "$@"; do wanted[$id]=1; done
while read -r unit; do
  [[ -n $unit ]] && enabled[$unit]=1
done < <(sed 's/#.*//; s/[[:space:]]*$//' "$enabled_list")

while IFS=$'\t' read -r id unit line class op old new test status; do
  [[ $id == id ]] && continue
  [[ $# -gt 0 && -z ${wanted[$id]:-} ]] && continue
  ids+=("$id") units+=("$unit") lines+=("$line") classes+=("$class") ops+=("$op")
  olds+=("$old") news+=("$new") tests+=("$test") states+=("$status")
done < "$table"

declare -A listed=()
for ((i = 0; i < ${#ids[@]}; i++)); do listed[${ids[i]}]=1 listed[${units[i]}]=1; done
for id in "$@"; do
  [[ -n ${listed[$id]:-} ]] || { echo "mutants: no row $id in $table"; exit 2; }
done
for unit in "${!enabled[@]}"; do
  (($# > 0)) || [[ -n ${listed[$unit]:-} ]] || { echo "mutants: enabled unit $unit has no row"; exit 2; }
done

throttle() { while (($(jobs -rp | wc -l) >= parallel)); do wait -n || true; done; }

# -----------------------------------------------------------------------------
# Mutated tree: a copy of rtl/, the rest of the tree linked
# -----------------------------------------------------------------------------
make_tree() {
  local dir=$1 unit=${2:-} line=${3:-} old=${4:-} new=${5:-} entry
  rm -rf "$dir"
  mkdir -p "$dir/tree"
  cp -r rtl "$dir/tree/rtl"
  for entry in * .[!.]*; do
    [[ -e $entry && $entry != rtl && $entry != build && $entry != .git ]] || continue
    ln -s "$root/$entry" "$dir/tree/$entry"
  done

  if [[ -n $unit ]] && ! OLD=$old NEW=$new NEAR=$line awk '
      function bare(text) { gsub(/[ \t\r]/, "", text); return text }
      { text[NR] = $0
        if (bare($0) == bare(ENVIRON["OLD"])) {
          near = ENVIRON["NEAR"] + 0
          distance = NR > near ? NR - near : near - NR
          if (!found || distance < best) { found = NR; best = distance }
        } }
      END {
        if (!found) exit 3
        for (i = 1; i <= NR; i++) {
          if (i == found) { match(text[i], /^[ \t]*/); print substr(text[i], 1, RLENGTH) ENVIRON["NEW"] }
          else print text[i]
        } }' "rtl/$unit" > "$dir/mutated.v"; then
    echo "line gone" > "$dir/verdict"
    return 1
  fi
  [[ -z $unit ]] || cp "$dir/mutated.v" "$dir/tree/rtl/$unit"
}

# -----------------------------------------------------------------------------
# One run of a catching test
# -----------------------------------------------------------------------------
# The test runner takes TEST_ROOT as the repository root, so the test builds
# from the copy and the product is never touched.
run_one() {
  local dir=$build/$1 test=$2 result code verdict
  make_tree "$dir" "${@:3}" || return 0

  awk -v name="$test" '$1 == name' "$test_list" > "$dir/tests.list"
  if [[ ! -s $dir/tests.list ]]; then
    echo "no verdict: $test is not in $test_list" > "$dir/verdict"
    return
  fi
  TEST_ROOT=$dir/tree NPROC=$cores dv/run_tests.sh "$dir/tests.list" "$dir/out" > "$dir/run.log" 2>&1 || true
  result=$(cat "$dir/out/test/result/$test" 2>/dev/null || echo "no result, see $dir/run.log")

  # build errors, time-outs and crashes give no verdict
  case $result in
    pass*) verdict=survived ;;
    "fail: build failed"* | "fail: timed out"* | "fail: no simulator"*) verdict="no verdict: $result" ;;
    "fail: exit status "*)
      code=${result#fail: exit status }
      if ((${code%% *} >= 128)); then verdict="no verdict: $result"; else verdict=killed; fi ;;
    fail*) verdict=killed ;;
    *) verdict="no verdict: $result" ;;
  esac
  echo "$verdict" > "$dir/verdict"
}

# -----------------------------------------------------------------------------
# One equivalence proof
# -----------------------------------------------------------------------------
# The proof runs in the row's folder, where gold/ is the product and gate/ the
# mutated tree. Only a completed proof of equivalence is a verdict.
run_proof() {
  local dir=$build/$1 proof=$2 code verdict
  make_tree "$dir" "${@:3}" || return 0
  ln -s "$root" "$dir/gold"
  ln -s tree "$dir/gate"
  if [[ ! -f $proof ]]; then
    echo "no verdict: no proof file $proof" > "$dir/verdict"
    return
  fi
  if ! command -v eqy > /dev/null; then
    echo "no verdict: eqy is not on PATH" > "$dir/verdict"
    return
  fi

  code=0
  (cd "$dir" && timeout "$PROOF_TIMEOUT" eqy -j "$cores" -f -d eqy "$root/$proof" > proof.log 2>&1) || code=$?
  if ((code == 0)) && [[ -f $dir/eqy/PASS ]]; then
    verdict=equivalent
  elif ((code == 124)); then
    verdict="no verdict: proof stopped after $PROOF_TIMEOUT s"
  elif [[ -f $dir/eqy/FAIL ]]; then
    verdict="not equivalent"
  else
    verdict="no verdict: proof ended without a result, exit status $code"
  fi
  echo "$verdict" > "$dir/verdict"
}

# -----------------------------------------------------------------------------
# Runs, with one unmutated run per catching test
# -----------------------------------------------------------------------------
# The cores are shared out when fewer runs than cores are due. A test bench
# of a whole core column takes over 15 minutes to build on one core, so the
# build limit is raised above the test runner's own default.
export BUILD_TIMEOUT=${BUILD_TIMEOUT:-2400}
PROOF_TIMEOUT=${PROOF_TIMEOUT:-900}
runs=$(for ((i = 0; i < ${#ids[@]}; i++)); do
  [[ ${states[i]} == left* || ${tests[i]} == "none yet" ]] || echo "${tests[i]}" "${ids[i]}"
done | awk '{ print $2; if ($1 !~ /^eqy:/ && !seen[$1]++) print "unmutated" }' | wc -l)
cores=$((${NPROC:-$(nproc)} / (runs < parallel ? (runs > 0 ? runs : 1) : parallel)))
cores=$((cores > 0 ? cores : 1))

start=$SECONDS
for ((i = 0; i < ${#ids[@]}; i++)); do
  [[ ${states[i]} == left* || ${tests[i]} == "none yet" ]] && continue
  if [[ ${tests[i]} == eqy:* ]]; then
    throttle
    run_proof "${ids[i]}" "${tests[i]#eqy:}" "${units[i]#rtl/}" "${lines[i]}" "${olds[i]}" "${news[i]}" &
    continue
  fi
  if [[ -z ${baselines[${tests[i]}]:-} ]]; then
    baselines[${tests[i]}]=1
    throttle
    run_one "unmutated.${tests[i]}" "${tests[i]}" &
  fi
  throttle
  run_one "${ids[i]}" "${tests[i]}" "${units[i]#rtl/}" "${lines[i]}" "${olds[i]}" "${news[i]}" &
done
wait

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
killed=0 survived=0 equivalent=0 open=0 failing=0 waived=0
for ((i = 0; i < ${#ids[@]}; i++)); do
  id=${ids[i]} test=${tests[i]} state=${states[i]}
  [[ $state == waived* ]] && waived=$((waived + 1))
  if [[ $state == left* ]]; then
    verdict=$state
  elif [[ $test == "none yet" ]]; then
    verdict="no verdict: no catching test yet"
  else
    verdict=$(cat "$build/$id/verdict" 2> /dev/null || echo "no verdict: no result")
  fi
  if [[ $state != left* && $test != "none yet" && $test != eqy:* ]]; then
    base=$(cat "$build/unmutated.$test/verdict" 2> /dev/null || echo "no result")
    if [[ $verdict != "line gone" && $base == killed ]]; then
      verdict="no verdict: $test fails on the unmutated RTL"
    elif [[ $verdict != "line gone" && $base != survived ]]; then
      verdict="no verdict: unmutated run of $test, ${base#no verdict: }"
    fi
  fi

  case $verdict in
    killed) killed=$((killed + 1)) ;;
    survived | "not equivalent") survived=$((survived + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    left*) ;;
    *) open=$((open + 1)) ;;
  esac
  note=
  if [[ -n ${enabled[${units[i]}]:-} ]]; then
    if [[ $verdict == survived && ($state == equivalent* || $state == waived*) ]]; then
      note=", $state"
    elif [[ $verdict != killed && $verdict != equivalent && $verdict != left* ]]; then
      note=", fails the target"
      failing=$((failing + 1))
    fi
  else
    note=", unit not enabled"
  fi
  printf '%-4s %-28s %-8s %-12s %-30s %s%s\n' "$id" "${units[i]}:${lines[i]}" "${classes[i]}" \
    "${ops[i]}" "$test" "$verdict" "$note"
done

if ((waived > 2)); then
  echo "mutants: $waived rows are waived, and at most two may be"
  failing=$((failing + 1))
fi
echo "mutants: ${#ids[@]} rows in $((SECONDS - start)) s, $open without a verdict, logs in $build"
echo "$killed killed, $equivalent equivalent, $survived survived"
((failing == 0))

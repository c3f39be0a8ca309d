#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : build and run the tests of a test list
# =============================================================================
set -euo pipefail
cd "${TEST_ROOT:-$(dirname "$0")/..}"
unset MAKEFLAGS MFLAGS MAKELEVEL

list=${1:-dv/tests.list}
build=${2:-build}
parallel=${NPROC:-$(nproc)}
# A full-matrix simulation takes up to 4 GB, so the job count follows memory too.
mem_jobs=$(($(awk '/MemTotal/ {print $2}' /proc/meminfo) / (4 * 1024 * 1024)))
((mem_jobs >= 1 && mem_jobs < parallel)) && parallel=$mem_jobs
test_limit=${TEST_TIMEOUT:-900}
build_limit=${BUILD_TIMEOUT:-1800}
fail_re="TEST FAILED|%Error|%Fatal${SIM_FAIL_RE:+|$SIM_FAIL_RE}"
out=$build/test
start=$SECONDS

rm -rf "$out"
mkdir -p "$out/log" "$out/result"

# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------
declare -a names=() sims=() tops=() lists=() bargs=() pargs=() seeds=() known=() limits=() dirs=()
declare -A builds=() seen=()
count=0
while read -r t_name t_sim t_top t_list t_args t_plus t_seed t_status t_limit t_extra; do
  [[ -z $t_name || $t_name == \#* ]] && continue
  [[ -z ${TEST_FILTER:-} || $t_name =~ $TEST_FILTER ]] || continue
  where="$list: test $t_name"
  [[ $t_name =~ ^[A-Za-z0-9_.-]+$ ]] || { echo "$where: bad name"; exit 2; }
  [[ -z ${seen[$t_name]:-} ]] || { echo "$where: listed twice"; exit 2; }
  [[ $t_sim == verilator || $t_sim == sim ]] || { echo "$where: unknown simulator '$t_sim'"; exit 2; }
  [[ -f $t_list ]] || { echo "$where: no file list '$t_list'"; exit 2; }
  [[ $t_seed =~ ^[1-9][0-9]*$ ]] || { echo "$where: seed must be a positive integer"; exit 2; }
  [[ -z $t_status || $t_status == known || $t_status == - ]] ||
    { echo "$where: eighth column must be known or -"; exit 2; }
  [[ -z $t_limit || $t_limit =~ ^[1-9][0-9]*$ ]] ||
    { echo "$where: time limit must be a positive number of seconds"; exit 2; }
  [[ -z $t_extra ]] || { echo "$where: too many columns"; exit 2; }
  [[ $t_status == - ]] && t_status=
  [[ $t_args == - ]] && t_args=
  [[ $t_plus == - ]] && t_plus=

  seen[$t_name]=1
  names[count]=$t_name sims[count]=$t_sim tops[count]=$t_top lists[count]=$t_list
  bargs[count]=${t_args//,/ } pargs[count]=${t_plus//,/ } seeds[count]=$t_seed
  known[count]=$t_status limits[count]=${t_limit:-$test_limit} dirs[count]=
  if [[ $t_sim == verilator ]]; then
    key=$(echo "$t_top $t_list ${bargs[count]}" | md5sum | cut -c1-12)
    dirs[count]=$build/sim/${t_top}_$key
    builds[${dirs[count]}]="$t_top $t_list ${bargs[count]}"
  fi
  count=$((count + 1))
done < "$list"

# Only test runs count against the slots, since the builds run beside them.
run_pids=()
running() {
  local count=0 pid
  for pid in "${run_pids[@]}"; do kill -0 "$pid" 2> /dev/null && count=$((count + 1)); done
  echo "$count"
}
throttle() { while (($(running) >= parallel)); do wait -n || true; done; }

# -----------------------------------------------------------------------------
# Verilator builds, one per distinct top, file list and build arguments
# -----------------------------------------------------------------------------
# Verilator's hierarchical makefile gives each block's verilation as one rule
# with two targets, so a parallel make can verilate a block twice at once into
# one folder and archive its library half-written. The blocks are verilated by
# a serial make first, and only the C++ compile runs in parallel.
build_steps() {
  local dir=$1 top=$2 jobs=$3
  shift 3
  verilator --cc --exe --main --timing --assert -O2 -j "$jobs" --quiet --x-assign unique \
    --x-initial unique --top-module "$top" --Mdir "$dir" "$@" || return
  if [[ -f $dir/V${top}_hier.mk ]]; then
    make -C "$dir" -f "V${top}_hier.mk" -s --no-print-directory hier_verilation || return
    make -C "$dir" -f "V${top}_hier.mk" -s --no-print-directory -j "$jobs" hier_build
  else
    make -C "$dir" -f "V${top}.mk" -s --no-print-directory -j "$jobs"
  fi
}
export -f build_steps

build_one() {
  local dir=$1 top=$2 flist=$3
  shift 3
  local rc=0 t0=$SECONDS
  timeout --kill-after=10 "$build_limit" bash -c 'build_steps "$@"' build "$dir" "$top" \
    "$build_jobs" -f "$flist" rtl/lint_waivers.vlt "$@" > "$dir/build.log" 2>&1 || rc=$?
  if ((rc == 0)); then
    touch "$dir/ok"
  elif ((rc == 124 || rc == 137)); then
    echo "build stopped after $build_limit s" >> "$dir/build.log"
  fi
  echo "$((SECONDS - t0))" > "$dir/done"
}

# The builds run beside the tests with half the slots' worth of compile jobs
# each, so a small machine is not held up by the full-matrix build before its
# first test starts.
build_jobs=$(((parallel + 1) / 2))

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
run_one() {
  local i=$1 log=$out/log/${names[$1]}.log rc=0 t0=$SECONDS verdict=
  if [[ ${sims[i]} == verilator && ! -f ${dirs[i]}/ok ]]; then
    local why
    why=$(grep -m1 '%Error' "${dirs[i]}/build.log" || tail -n1 "${dirs[i]}/build.log")
    verdict="fail: build failed, see ${dirs[i]}/build.log: $why"
  elif [[ ${sims[i]} == verilator ]]; then
    # shellcheck disable=SC2086
    timeout --kill-after=10 "${limits[i]}" stdbuf -oL "${dirs[i]}/V${tops[i]}" \
      +verilator+seed+"${seeds[i]}" +verilator+rand+reset+2 +seed="${seeds[i]}" ${pargs[i]} \
      > "$log" 2>&1 || rc=$?
  elif [[ -z ${SIM_RUN:-} ]]; then
    verdict="fail: no simulator command (SIM_RUN is empty)"
  else
    # SIM_RUN names these five
    local list=${lists[i]} args=${bargs[i]} top=${tops[i]} seed=${seeds[i]}
    local plusargs="+seed=${seeds[i]} ${pargs[i]}"
    eval "timeout --kill-after=10 ${limits[i]} $SIM_RUN" > "$log" 2>&1 || rc=$?
  fi

  if [[ -n $verdict ]]; then
    echo "$verdict" >> "$log"
  elif ((rc == 124 || rc == 137)); then
    verdict="fail: timed out after ${limits[i]} s"
    echo "$verdict" >> "$log"
  elif grep -Eq "$fail_re" "$log"; then
    verdict="fail: $(grep -Em1 "$fail_re" "$log")"
  elif ((rc != 0)); then
    verdict="fail: exit status $rc"
  elif ! grep -qx 'TEST PASSED' "$log"; then
    verdict="fail: no TEST PASSED line"
  else
    verdict=pass
  fi
  echo "$verdict ($((SECONDS - t0)) s)" > "$out/result/${names[i]}"
}

# Builds start first and tests follow, longest time limit first, so the long
# full-matrix runs overlap the Verilator builds. A Verilator test is started
# once its build has ended. Old markers of a reused build folder go first, so
# that no test takes them for the new build's.
for dir in "${!builds[@]}"; do
  mkdir -p "$dir"
  rm -f "$dir/ok" "$dir/done"
done
for dir in "${!builds[@]}"; do
  # shellcheck disable=SC2086
  build_one "$dir" ${builds[$dir]} &
done

mapfile -t waiting < <(for ((i = 0; i < count; i++)); do echo "${limits[i]} $i"; done |
  sort -s -k1,1nr | cut -d' ' -f2)
while ((${#waiting[@]} > 0)); do
  later=()
  for i in "${waiting[@]}"; do
    if [[ ${sims[i]} == verilator && ! -f ${dirs[i]}/done ]]; then
      later+=("$i")
      continue
    fi
    throttle
    run_one "$i" &
    run_pids+=($!)
  done
  waiting=("${later[@]}")
  ((${#waiting[@]} == 0)) || wait -n || true
done
wait
build_time=0
for dir in "${!builds[@]}"; do
  ((build_time >= $(cat "$dir/done"))) || build_time=$(cat "$dir/done")
done

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
passed=0 failed=0 known_failing=0
for ((i = 0; i < count; i++)); do
  result=$(cat "$out/result/${names[i]}")
  if [[ $result == pass* ]]; then
    passed=$((passed + 1))
    [[ ${known[i]} == known ]] && result="$result, listed as a known issue"
  elif [[ ${known[i]} == known ]]; then
    known_failing=$((known_failing + 1))
    result="known issue, $result"
  else
    failed=$((failed + 1))
  fi
  printf '%-32s %s\n' "${names[i]}" "$result"
done

echo "test: ${#builds[@]} builds (longest $build_time s), $count tests in $((SECONDS - start)) s, logs in $out/log"
((known_failing == 0)) || echo "known issues: $known_failing failing"
echo "$passed passed, $failed failed"
((count > 0 && failed == 0))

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
mkdir -p "$out/log" "$out/result" "$out/time" "$out/coverage"
touch "$out/coverage.list"

# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------
declare -a names=() sims=() tops=() lists=() bargs=() pargs=() seeds=() known=() limits=() dirs=()
declare -A builds=() seen=() covered=()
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
    # The full-matrix builds are left without coverage counters, so that the
    # longest Verilator runs keep their speed.
    if [[ " ${bargs[count]} " != *" --hierarchical "* ]]; then
      covered[${dirs[count]}]=1
      echo "$t_name" >> "$out/coverage.list"
    fi
  fi
  count=$((count + 1))
done < "$list"
echo "${TEST_FILTER:-}" > "$out/filter"

# CPU seconds of the calling shell's finished children, from the times builtin
cpu_seconds() {
  times > "$1.times"
  awk 'NR == 2 {
         total = 0
         for (i = 1; i <= 2; i++) { split($i, part, /[ms]/); total += part[1] * 60 + part[2] }
         printf "%.1f\n", total
       }' "$1.times" > "$1"
  rm -f "$1.times"
}

# -----------------------------------------------------------------------------
# Verilator builds, one per distinct top, file list and build arguments
# -----------------------------------------------------------------------------
# Verilator's hierarchical makefile gives each block's verilation as one rule
# with two targets, so a parallel make can verilate a block twice at once into
# one folder and archive its library half-written. The blocks are verilated by
# a serial make first, and only the C++ compile runs in parallel.
verilate_steps() {
  local dir=$1 top=$2 groups=$3
  shift 3
  verilator --cc --exe --main --timing --assert -O2 -j 1 --output-groups "$groups" --quiet \
    --x-assign unique --x-initial unique --top-module "$top" --Mdir "$dir" "$@" || return
  if [[ -f $dir/V${top}_hier.mk ]]; then
    make -C "$dir" -f "V${top}_hier.mk" -s --no-print-directory hier_verilation
  fi
}

compile_steps() {
  local dir=$1 top=$2 jobs=$3
  if [[ -f $dir/V${top}_hier.mk ]]; then
    make -C "$dir" -f "V${top}_hier.mk" -s --no-print-directory -j "$jobs" hier_build
  else
    make -C "$dir" -f "V${top}.mk" -s --no-print-directory -j "$jobs"
  fi
}
export -f verilate_steps compile_steps

# Both steps share the build's time limit, which leaves out the time that the
# compile waits for its slots.
build_step() {
  local step=$1 dir=$2 top=$3 flist=$4 rc=0 left=$build_limit t0=$SECONDS
  shift 4
  [[ $step == verilate ]] || left=$((build_limit - $(cat "$dir/verilate_wall")))
  if ((left <= 0)); then
    rc=124
  elif [[ $step == verilate ]]; then
    local coverage=()
    [[ -z ${covered[$dir]:-} ]] || coverage=(--coverage-line --coverage-user)
    timeout --kill-after=10 "$left" bash -c 'verilate_steps "$@"' build "$dir" "$top" \
      "$compile_jobs" -f "$flist" rtl/lint_waivers.vlt "${coverage[@]}" "$@" \
      >> "$dir/build.log" 2>&1 || rc=$?
  else
    timeout --kill-after=10 "$left" bash -c 'compile_steps "$@"' build "$dir" "$top" \
      "$compile_jobs" >> "$dir/build.log" 2>&1 || rc=$?
  fi
  cpu_seconds "$dir/cpu_$step"
  echo "$((SECONDS - t0))" > "$dir/${step}_wall"
  if ((rc == 124 || rc == 137)); then
    echo "build stopped after $build_limit s" >> "$dir/build.log"
  elif ((rc == 0)); then
    touch "$dir/$step.ok"
  fi
}

# A build takes one slot to verilate and this many to compile, its C++ split
# into as many files.
compile_jobs=$(((parallel + 1) / 2))

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
run_one() {
  local i=$1 log=$out/log/${names[$1]}.log rc=0 t0=$SECONDS verdict= coverage=
  if [[ ${sims[i]} == verilator && ! -f ${dirs[i]}/ok ]]; then
    local why
    why=$(grep -m1 '%Error' "${dirs[i]}/build.log" || tail -n1 "${dirs[i]}/build.log")
    verdict="fail: build failed, see ${dirs[i]}/build.log: $why"
  elif [[ ${sims[i]} == verilator ]]; then
    [[ -z ${covered[${dirs[i]}]:-} ]] ||
      coverage=+verilator+coverage+file+$out/coverage/${names[i]}.dat
    # shellcheck disable=SC2086
    timeout --kill-after=10 "${limits[i]}" stdbuf -oL "${dirs[i]}/V${tops[i]}" \
      +verilator+seed+"${seeds[i]}" +verilator+rand+reset+2 $coverage +seed="${seeds[i]}" \
      ${pargs[i]} > "$log" 2>&1 || rc=$?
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
  cpu_seconds "$out/time/${names[i]}.cpu"
  echo "$((SECONDS - t0))" > "$out/time/${names[i]}.wall"
  echo "$verdict ($((SECONDS - t0)) s)" > "$out/result/${names[i]}"
}

# -----------------------------------------------------------------------------
# Scheduler
# -----------------------------------------------------------------------------
# Builds and runs share the slots. A waiting build step goes before every
# waiting run, so the Verilator models are ready early, and runs start longest
# time limit first, so the long full-matrix runs overlap the builds. A
# Verilator test starts once its build has ended.
declare -A job_slots=() job_step=() built=()
declare -a verilate_queue=() compile_queue=()
used=0

launch() {
  local slots=$1 step=$2
  shift 2
  "$@" &
  job_slots[$!]=$slots job_step[$!]=$step
  used=$((used + slots))
}

reap() {
  local pid= step dir
  wait -n -p pid || true
  [[ -n ${pid:-} && -n ${job_slots[$pid]:-} ]] || return 0
  used=$((used - job_slots[$pid]))
  step=${job_step[$pid]}
  unset "job_slots[$pid]" "job_step[$pid]"
  dir=${step#*:}
  case $step in
    verilate:*)
      if [[ -f $dir/verilate.ok ]]; then
        compile_queue+=("$dir")
        return 0
      fi ;;
    compile:*)
      [[ ! -f $dir/compile.ok ]] || touch "$dir/ok" ;;
    *) return 0 ;;
  esac
  built[$dir]=1
  echo "$((SECONDS - $(cat "$dir/start")))" > "$dir/wall"
}

# Old markers of a reused build folder go first, so that no test takes them
# for the new build's.
for dir in "${!builds[@]}"; do
  mkdir -p "$dir"
  rm -f "$dir"/{ok,verilate.ok,compile.ok,cpu_verilate,cpu_compile,verilate_wall,compile_wall}
  rm -f "$dir"/{wall,build.log}
  verilate_queue+=("$dir")
done

mapfile -t waiting < <(for ((i = 0; i < count; i++)); do echo "${limits[i]} $i"; done |
  sort -s -k1,1nr | cut -d' ' -f2)
while :; do
  while :; do
    free=$((parallel - used))
    if ((${#compile_queue[@]} > 0 && free >= compile_jobs)); then
      dir=${compile_queue[0]}
      compile_queue=("${compile_queue[@]:1}")
      # shellcheck disable=SC2086
      launch "$compile_jobs" "compile:$dir" build_step compile "$dir" ${builds[$dir]}
      continue
    fi
    if ((${#verilate_queue[@]} > 0 && free >= 1)); then
      dir=${verilate_queue[0]}
      verilate_queue=("${verilate_queue[@]:1}")
      echo "$SECONDS" > "$dir/start"
      # shellcheck disable=SC2086
      launch 1 "verilate:$dir" build_step verilate "$dir" ${builds[$dir]}
      continue
    fi
    ((${#compile_queue[@]} + ${#verilate_queue[@]} == 0 && free >= 1)) || break
    started=
    for index in "${!waiting[@]}"; do
      i=${waiting[index]}
      [[ ${sims[i]} == verilator && -z ${built[${dirs[i]}]:-} ]] && continue
      unset "waiting[$index]"
      launch 1 "run:$i" run_one "$i"
      started=1
      break
    done
    [[ -n $started ]] || break
  done
  ((${#job_slots[@]} > 0)) || break
  reap
done
if ((${#waiting[@]} > 0)); then
  echo "test: ${#waiting[@]} tests were never started"
  exit 1
fi

# -----------------------------------------------------------------------------
# Times
# -----------------------------------------------------------------------------
# Wall and CPU seconds of every build and run, for adding up the suite's cost
{
  printf '%-6s %-40s %7s %7s\n' kind name wall_s cpu_s
  for dir in "${!builds[@]}"; do
    printf '%-6s %-40s %7s %7s\n' build "${dir##*/}" "$(cat "$dir/wall")" \
      "$(cat "$dir"/cpu_* | awk '{sum += $1} END {print sum}')"
  done
  for ((i = 0; i < count; i++)); do
    printf '%-6s %-40s %7s %7s\n' test "${names[i]}" "$(cat "$out/time/${names[i]}.wall")" \
      "$(cat "$out/time/${names[i]}.cpu")"
  done
} > "$out/times.txt"
build_time=$(awk '$1 == "build" && $3 > max {max = $3} END {print max + 0}' "$out/times.txt")
build_cpu=$(awk '$1 == "build" {sum += $4} END {printf "%.0f", sum}' "$out/times.txt")
test_cpu=$(awk '$1 == "test" {sum += $4} END {printf "%.0f", sum}' "$out/times.txt")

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
  printf '%-36s %s\n' "${names[i]}" "$result"
done

echo "test: ${#builds[@]} builds (longest $build_time s, $build_cpu s CPU in all)," \
  "$count tests in $((SECONDS - start)) s ($test_cpu s CPU), $parallel slots," \
  "times in $out/times.txt, logs in $out/log"
((known_failing == 0)) || echo "known issues: $known_failing failing"
echo "$passed passed, $failed failed"
((count > 0 && failed == 0))

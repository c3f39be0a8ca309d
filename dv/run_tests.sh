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
test_limit=${TEST_TIMEOUT:-900}
build_limit=${BUILD_TIMEOUT:-1800}
file_limit=${FILE_TIMEOUT:-300}
fail_re="TEST FAILED|%Error|%Fatal${SIM_FAIL_RE:+|$SIM_FAIL_RE}"
out=$build/test
start=$SECONDS

# -----------------------------------------------------------------------------
# Memory
# -----------------------------------------------------------------------------
# Peak resident memory in MB of each kind of job, the largest that the runner
# measured in the suite (build/test/times.txt) with about a tenth added. No
# full-matrix simulator run is listed now, and the value for one is the 4 GB
# seen before. A compile job takes one group file of a build. A job starts only
# while its peak and those of the running jobs fit in nine tenths of the
# machine's memory.
mem_verilate=2200         # one verilation, two-chip model 1,974
mem_compile=2500          # one C++ compile job, one group file
mem_verilator=200         # one Verilator run, target_trailer 161
mem_sim=1800              # one simulator run on two core columns, 1,641
mem_sim_matrix=4096       # one simulator run on the full matrix
mem_budget=$(($(awk '/MemTotal/ {print $2}' /proc/meminfo) / 1024 * 9 / 10))

rm -rf "$out"
mkdir -p "$out/log" "$out/result" "$out/time" "$out/coverage"
touch "$out/coverage.list"

# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------
declare -a names=() sims=() tops=() lists=() bargs=() pargs=() seeds=() known=() limits=() dirs=()
declare -a mems=() own=()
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
  known[count]=$t_status limits[count]=${t_limit:-$test_limit} own[count]=0 dirs[count]=
  [[ -z $t_limit ]] || own[count]=1
  if [[ $t_sim == verilator ]]; then
    mems[count]=$mem_verilator
  elif [[ $t_top == lroc_tb && " ${bargs[count]} " != *" -GN_COL="* ]]; then
    mems[count]=$mem_sim_matrix
  else
    mems[count]=$mem_sim
  fi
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

# Largest resident memory in MB of any one process of a command, into a file
peak() {
  local file=$1
  shift
  /usr/bin/time -q -f %M -o "$file.kb" "$@"
}

peak_mb() {
  [[ -f $1 ]] || { echo -; return; }
  awk '/^[0-9]+$/ {kb = $1} END {printf "%.0f\n", kb / 1024}' "$1"
}
export -f peak

# -----------------------------------------------------------------------------
# Verilator builds, one per distinct top, file list and build arguments
# -----------------------------------------------------------------------------
# Verilator splits the C++ into files of about this many statements and its
# functions at this many, and joins the files into a fixed number of groups,
# whatever the number of slots. Each file then compiles in well under a minute,
# and the groups save most of the header parsing of hundreds of small files,
# which took the two-column model's compile from 907 s to 461 s of CPU time.
split_statements=20000
split_function=3000
output_groups=32
export split_statements split_function output_groups file_limit

# A model with less C++ than this is compiled as one file, and one built at
# OPT_FAST=-O0 with less than four times as much, so that its few files do not
# pay for building and loading the two precompiled headers. The code that runs
# once is then compiled at OPT_FAST as well. Larger models at -Os or -O1 took
# longer as one file.
single_bytes=4000000
export single_bytes

# Verilator's hierarchical makefile gives each block's verilation as one rule
# with two targets, so a parallel make can verilate a block twice at once into
# one folder and archive its library half-written. The blocks are verilated by
# a serial make first, and only the C++ compile runs in parallel.
#
# A checker bound into a hierarchical block must be verilated with that block,
# because the top sees only the block's ports. For a top file list NAME.f, the
# list NAME.BLOCK.f, where it exists, is added to the verilation of BLOCK alone,
# and then the blocks and the top are verilated. The testbench's own sources
# (dv/tb) are left out of a block's verilation, because Verilator keeps the
# classes of the testbench package in every block's library, a fifth of the
# full-matrix model's compile.
#
# Verilator's wrapper of a block evaluates it at every trigger of any logic
# that drives one of its inputs. Where NAME.BLOCK.edges exists, the block is
# verilated first and its wrapper rewritten (dv/tb/hier_edges.py), so that the
# block is evaluated at the rising edge of its clock, and between edges only
# when an input named in that file changes. The top is verilated with the
# rewritten wrapper.
#
# Once it has written the plan of a hierarchical build, Verilator runs make on
# it and verilates every block and the top, before their arguments are edited
# here, and the steps below verilate them again. MAKE=true ends the first call
# at the plan. The full-matrix model then verilated in 34 s of CPU instead of
# 65 s, with the same C++ but for the wrapper's hash of the build folder.
verilate_steps() {
  local dir=$1 top=$2 flist=$3 args block extra edges
  shift 3
  MAKE=true verilator --cc --exe --main --timing --assert -O2 -j 1 --quiet \
    --output-groups "$output_groups" --output-split "$split_statements" \
    --output-split-cfuncs "$split_function" --x-assign unique --x-initial unique \
    --top-module "$top" --Mdir "$dir" -f "$flist" "$@" || return
  [[ -f $dir/V${top}_hier.mk ]] || return 0
  for args in "$dir"/V*__hierMkArgs.f; do
    block=${args##*/V} block=${block%__hierMkArgs.f}
    extra=${flist%.f}.$block.f
    [[ $block != "$top" ]] || continue
    sed -i '\,^dv/tb/[^ ]*\.sv$,d' "$args"
    [[ ! -f $extra ]] || echo "-f $extra" >> "$args"
  done
  for args in "$dir"/V*__hierMkArgs.f; do
    block=${args##*/V} block=${block%__hierMkArgs.f}
    edges=${flist%.f}.$block.edges
    [[ $block != "$top" && -f $edges ]] || continue
    rm -f "$dir/V$block/$block.sv"
    make -C "$dir" -f "V${top}_hier.mk" -s --no-print-directory "V$block/$block.sv" || return
    # shellcheck disable=SC2046
    python3 dv/tb/hier_edges.py "$dir/V$block/$block.sv" $(sed 's,//.*,,' "$edges") || return
  done
  make -C "$dir" -f "V${top}_hier.mk" -s --no-print-directory hier_verilation
}

# Every compiler process runs under a CPU-time limit of its own, and its times
# go to objects.txt. The code that runs once (the Slow files) is compiled at
# -O0, unless the build column sets OPT_SLOW.
#
# Verilator's run-time library is compiled into every model, and most builds
# compile it with the same command. Its objects are kept in runtime_cache by a
# hash of the command and the Verilator version. The first build to need them
# compiles them under a lock, and the others wait for it and copy them. The
# folder is build/sim/runtime unless RUNTIME_CACHE names another, so that the
# runs of another list can take the objects of an earlier run.
#
# The command is read with make -n -B, and make remakes a makefile that it
# reads even under -n. A hierarchical build's makefile has a rule of its own
# (verilate the top after its blocks), so -B would verilate the blocks and the
# top again and undo the rewritten wrapper; -o keeps the makefile as it is.
runtime_cache=${RUNTIME_CACHE:-$build/sim/runtime}
runtime_cache=$(mkdir -p "$runtime_cache" && cd "$runtime_cache" && pwd)
export runtime_cache

runtime_objects() {
  local dir=$1 top=$2 wrap=$3 name key
  shift 3
  for name in $(awk '/^VM_GLOBAL_(FAST|SLOW) \+=/ {take = 1; next}
                     take && /^ / {print $1; next} {take = 0}' "$dir/V${top}_classes.mk"); do
    key=$( (verilator --version
      make -C "$dir" -f "V${top}.mk" -o "V${top}.mk" -n -B --no-print-directory OPT_SLOW=-O0 \
        "$@" "$name.o") |
      md5sum | cut -c1-16)
    (
      flock 9
      if [[ ! -f $runtime_cache/$key.o ]]; then
        make -C "$dir" -f "V${top}.mk" -s --no-print-directory OPT_SLOW=-O0 OBJCACHE="$wrap" \
          "$@" "$name.o" || exit
        cp "$dir/$name.o" "$runtime_cache/$key.o.new"
        mv "$runtime_cache/$key.o.new" "$runtime_cache/$key.o"
      fi
    ) 9> "$runtime_cache/$key.lock" || return
    cp "$runtime_cache/$key.o" "$dir/$name.o"
  done
}

compile_steps() {
  local dir=$1 top=$2 jobs=$3 files
  shift 3
  files=$(cd "$dir" && pwd)/objects.txt
  local wrap="ulimit -c 0; ulimit -t $file_limit; /usr/bin/time -a -o $files -f '%e %U %S %C'"
  runtime_objects "$dir" "$top" "$wrap" "$@" || return
  if [[ -f $dir/V${top}_hier.mk ]]; then
    make -C "$dir" -f "V${top}_hier.mk" -s --no-print-directory -j "$jobs" \
      OPT_SLOW=-O0 OBJCACHE="$wrap" "$@" hier_build
  else
    local whole=() limit=$single_bytes
    [[ " $* " != *" OPT_FAST=-O0 "* ]] || limit=$((4 * single_bytes))
    (($(cat "$dir/V$top"*.cpp | wc -c) >= limit)) || whole=(VM_PARALLEL_BUILDS=0)
    make -C "$dir" -f "V${top}.mk" -s --no-print-directory -j "$jobs" \
      OPT_SLOW=-O0 OBJCACHE="$wrap" "${whole[@]}" "$@"
  fi
}
export -f verilate_steps compile_steps runtime_objects

# Wall and CPU seconds of each compiled file (object or header), from
# objects.txt, longest first
compiled_files() {
  [[ -f $1/objects.txt ]] || return 0
  awk '/^[0-9.]+ [0-9.]+ [0-9.]+ / {
         name = ""
         for (i = 4; i <= NF; i++) {
           if ($(i - 1) == "-o") name = $i
           else if (name == "" && $i ~ /\.cpp$/) name = $i
         }
         sub(/.*\//, "", name)
         printf "%.1f %.1f %s\n", $1, $2 + $3, name
       }' "$1/objects.txt" | sort -k2,2nr
}

# Each step has the build limit to itself, on its CPU time, so a compile on
# several slots is held to the time it would take on one, and neither the time
# that a step waits for its slots nor the load of other work counts. Its wall
# time is stopped only at twice the limit, against a hang, because on a loaded
# machine three wall seconds passed for each CPU second of a compile.
build_step() {
  local step=$1 dir=$2 jobs=$3 top=$4 flist=$5 rc=0 t0=$SECONDS cpu
  local argument options=() variables=()
  shift 5
  # make variables of the C++ compile (NAME=VALUE) and Verilator options
  for argument in "$@"; do
    if [[ $argument =~ ^[A-Z][A-Z0-9_]*= ]]; then
      variables+=("$argument")
    else
      options+=("$argument")
    fi
  done
  if [[ $step == verilate ]]; then
    local coverage=()
    [[ -z ${covered[$dir]:-} ]] || coverage=(--coverage-line --coverage-user)
    peak "$dir/peak_$step" timeout --kill-after=10 "$((2 * build_limit))" \
      bash -c 'verilate_steps "$@"' build "$dir" "$top" \
      "$flist" rtl/lint_waivers.vlt "${coverage[@]}" "${options[@]}" \
      >> "$dir/build.log" 2>&1 || rc=$?
  else
    rm -f "$dir/objects.txt"
    peak "$dir/peak_$step" timeout --kill-after=10 "$((2 * build_limit))" \
      bash -c 'compile_steps "$@"' build "$dir" "$top" \
      "$jobs" "${variables[@]}" >> "$dir/build.log" 2>&1 || rc=$?
  fi
  cpu_seconds "$dir/cpu_$step"
  echo "$((SECONDS - t0))" > "$dir/${step}_wall"
  cpu=$(cat "$dir/cpu_$step")
  if ((rc == 124 || rc == 137)); then
    echo "build stopped: $step ran $((2 * build_limit)) s" >> "$dir/build.log"
  elif [[ $step == compile ]] && compiled_files "$dir" | awk -v limit="$file_limit" \
      '$2 >= limit - 1 {print "build stopped: " $3 " compiled " limit " s of CPU"; found = 1}
       END {exit !found}' >> "$dir/build.log"; then
    :
  elif ((rc == 0)) && awk -v cpu="$cpu" -v limit="$build_limit" 'BEGIN {exit !(cpu > limit)}'; then
    echo "build stopped: $step took $cpu s of CPU, over its $build_limit s" >> "$dir/build.log"
  elif ((rc == 0)); then
    touch "$dir/$step.ok"
  fi
}

# A build takes one slot to verilate and up to this many to compile.
compile_jobs=$(((parallel + 3) / 4))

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
    peak "$out/time/${names[i]}.peak" timeout --kill-after=10 "${limits[i]}" \
      stdbuf -oL "${dirs[i]}/V${tops[i]}" \
      +verilator+seed+"${seeds[i]}" +verilator+rand+reset+2 $coverage +seed="${seeds[i]}" \
      ${pargs[i]} > "$log" 2>&1 || rc=$?
  elif [[ -z ${SIM_RUN:-} ]]; then
    verdict="fail: no simulator command (SIM_RUN is empty)"
  else
    # SIM_RUN names these five
    local list=${lists[i]} args=${bargs[i]} top=${tops[i]} seed=${seeds[i]}
    local plusargs="+seed=${seeds[i]} ${pargs[i]}"
    eval "peak $out/time/${names[i]}.peak timeout --kill-after=10 ${limits[i]} $SIM_RUN" \
      > "$log" 2>&1 || rc=$?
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
# Builds and runs share the slots, one per core, and a job starts whenever a
# slot is free and its memory fits. A waiting build step goes first, so the
# Verilator models are ready early, but it never holds a slot back from the
# runs: a compile takes as many of its slots as are free, at least one. Among
# the runs that are ready, those with the longest time limit go first, and at
# equal limits those that set their own.
#
# A compile keeps its slots to its end, though its last files may leave some of
# them idle, so a compile takes no more than a quarter of the slots.
declare -A job_slots=() job_step=() job_mem=() built=()
declare -a verilate_queue=() compile_queue=()
used=0 mem_used=0

launch() {
  local slots=$1 mem=$2 step=$3
  shift 3
  "$@" &
  job_slots[$!]=$slots job_mem[$!]=$mem job_step[$!]=$step
  used=$((used + slots)) mem_used=$((mem_used + mem))
}

reap() {
  local pid= step dir
  wait -n -p pid || true
  [[ -n ${pid:-} && -n ${job_slots[$pid]:-} ]] || return 0
  used=$((used - job_slots[$pid])) mem_used=$((mem_used - job_mem[$pid]))
  step=${job_step[$pid]}
  unset "job_slots[$pid]" "job_step[$pid]" "job_mem[$pid]"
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

fits() {
  ((mem_used == 0 || mem_used + $1 <= mem_budget))
}

# Old markers of a reused build folder go first, so that no test takes them
# for the new build's. The builds whose tests have the most time in their
# limits are verilated first.
for dir in "${!builds[@]}"; do
  mkdir -p "$dir"
  rm -f "$dir"/{ok,verilate.ok,compile.ok,cpu_verilate,cpu_compile,verilate_wall,compile_wall}
  rm -f "$dir"/{wall,build.log,objects.txt}
done
mapfile -t verilate_queue < <(for dir in "${!builds[@]}"; do
  total=0
  for ((i = 0; i < count; i++)); do
    [[ ${dirs[i]} != "$dir" ]] || total=$((total + limits[i]))
  done
  echo "$total $dir"
done | sort -s -k1,1nr | cut -d' ' -f2)

mapfile -t waiting < <(for ((i = 0; i < count; i++)); do echo "${limits[i]} ${own[i]} $i"; done |
  sort -s -k1,1nr -k2,2nr | cut -d' ' -f3)
while :; do
  while :; do
    free=$((parallel - used))
    ((free >= 1)) || break
    if ((${#compile_queue[@]} > 0)); then
      jobs=$((free < compile_jobs ? free : compile_jobs))
      if fits $((jobs * mem_compile)); then
        dir=${compile_queue[0]}
        compile_queue=("${compile_queue[@]:1}")
        # shellcheck disable=SC2086
        launch "$jobs" $((jobs * mem_compile)) "compile:$dir" \
          build_step compile "$dir" "$jobs" ${builds[$dir]}
        continue
      fi
    fi
    if ((${#verilate_queue[@]} > 0)) && fits "$mem_verilate"; then
      dir=${verilate_queue[0]}
      verilate_queue=("${verilate_queue[@]:1}")
      echo "$SECONDS" > "$dir/start"
      # shellcheck disable=SC2086
      launch 1 "$mem_verilate" "verilate:$dir" build_step verilate "$dir" 1 ${builds[$dir]}
      continue
    fi
    started=
    for index in "${!waiting[@]}"; do
      i=${waiting[index]}
      [[ ${sims[i]} == verilator && -z ${built[${dirs[i]}]:-} ]] && continue
      fits "${mems[i]}" || continue
      unset "waiting[$index]"
      launch 1 "${mems[i]}" "run:$i" run_one "$i"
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
# Wall and CPU seconds and peak memory of every build and run, for adding up
# the suite's cost and setting the memory rule. A build gives the peaks of its
# verilation and of one compile job, the CPU seconds of each step, and its
# longest compiled file.
{
  printf '%-6s %-40s %7s %7s %11s %10s %9s %6s %s\n' kind name wall_s cpu_s peak_mb \
    verilate_s compile_s file_s file
  for dir in "${!builds[@]}"; do
    file_cpu= file_name=
    read -r _ file_cpu file_name < <(compiled_files "$dir" | head -n 1) || true
    printf '%-6s %-40s %7s %7s %11s %10s %9s %6s %s\n' build "${dir##*/}" "$(cat "$dir/wall")" \
      "$(cat "$dir"/cpu_* | awk '{sum += $1} END {print sum}')" \
      "$(peak_mb "$dir/peak_verilate.kb")/$(peak_mb "$dir/peak_compile.kb")" \
      "$(cat "$dir/cpu_verilate" 2> /dev/null || echo -)" \
      "$(cat "$dir/cpu_compile" 2> /dev/null || echo -)" "${file_cpu:--}" "${file_name:--}"
  done
  for ((i = 0; i < count; i++)); do
    printf '%-6s %-40s %7s %7s %11s\n' test "${names[i]}" "$(cat "$out/time/${names[i]}.wall")" \
      "$(cat "$out/time/${names[i]}.cpu")" "$(peak_mb "$out/time/${names[i]}.peak.kb")"
  done
} > "$out/times.txt"
build_time=$(awk '$1 == "build" && $3 > max {max = $3} END {print max + 0}' "$out/times.txt")
build_cpu=$(awk '$1 == "build" {sum += $4} END {printf "%.0f", sum}' "$out/times.txt")
step_cpu=$(awk '$1 == "build" {for (i = 6; i <= 7; i++) if ($i + 0 > max) max = $i + 0}
                END {printf "%.0f", max}' "$out/times.txt")
file_cpu=$(awk '$1 == "build" && $8 + 0 > max {max = $8 + 0} END {printf "%.0f", max}' \
  "$out/times.txt")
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

echo "test: ${#builds[@]} builds (longest $build_time s, $build_cpu s CPU in all, longest step" \
  "$step_cpu s of CPU against $build_limit s, longest file $file_cpu s against $file_limit s)," \
  "$count tests in $((SECONDS - start)) s ($test_cpu s CPU), $parallel slots," \
  "times in $out/times.txt, logs in $out/log"
((known_failing == 0)) || echo "known issues: $known_failing failing"
echo "$passed passed, $failed failed"
((count > 0 && failed == 0))

#!/usr/bin/env bash
# =============================================================================
# netlist_sim.sh : one simulator run of the synthesized netlist
# =============================================================================
# usage: netlist_sim.sh NAME LOG LIMIT_S RESULT -- SIMULATOR COMMAND..
set -uo pipefail

name=$1 log=$2 limit=$3 result=$4
shift 4
[[ ${1:-} == -- ]] && shift
start=$SECONDS
mkdir -p "$(dirname "$log")" "$(dirname "$result")"

# value of NAME=VALUE in a line of such fields
field() {
  tr ' ' '\n' <<< "$2" | awk -F= -v name="$1" '$1 == name {print $2; exit}'
}

finish() {
  echo "$name: $1 ($2, $((SECONDS - start)) s, log $log)" | tee "$result"
  [[ $1 == PASS ]]
  exit
}

command -v "$1" > /dev/null || finish FAIL "$1 not found"
timeout --kill-after=10 "$limit" "$@" > "$log" 2>&1
status=$?

# verdict as dv/run_tests.sh gives it
((status == 124 || status == 137)) && finish FAIL "stopped after $limit s"
failure=$(grep -Em1 'TEST FAILED|^(ERROR|FATAL):' "$log")
[[ -z $failure ]] || finish FAIL "$failure"
((status == 0)) || finish FAIL "exit status $status"
grep -qx 'TEST PASSED' "$log" || finish FAIL "no TEST PASSED line"

run=$(grep -m1 '^RUN ' "$log" | grep -o 'crossings=[0-9]*')
events=$(grep -m1 '^FIGURES first_block_idle_max' "$log" | grep -o 'events=[0-9]* hits=[0-9]*')
summary="${run:-crossings not reported}, ${events:-no event figures}"

# A luminosity run must have compared whole nibbles with the model.
if [[ " $* " == *" +TEST=lumi_"* ]]; then
  line=$(grep -m1 '^FIGURES lumi_nibbles=' "$log")
  nibbles=$(grep -o 'lumi_nibbles=[0-9]*' <<< "$line" | cut -d= -f2)
  bins=$(grep -o 'lumi_bins=[0-9]*' <<< "$line" | cut -d= -f2)
  hits=$(grep -o 'lumi_hits_counted=[0-9]*' <<< "$line" | cut -d= -f2)
  [[ -n $nibbles && -n $bins && -n $hits ]] || finish FAIL "no luminosity figures"
  ((nibbles > 0)) || finish FAIL "no nibble compared"
  summary+=", $nibbles nibbles with $bins bins and $hits hits compared"
fi

# A merging run must have forwarded the neighbor's blocks on a tagged chip,
# with at least one break block.
if [[ " $* " == *" +TEST=merge_"* ]]; then
  line=$(grep -m1 '^FIGURE neighbor ' "$log")
  tagged=$(field tagged "$(grep -m1 '^FIGURES tagged=' "$log")")
  forwarded=$(field forwarded "$line")
  breaks=$(field breaks "$line")
  events=$(field events "$line")
  whole=$(field whole "$line")
  [[ -n $tagged && -n $forwarded && -n $breaks && -n $events && -n $whole ]] ||
    finish FAIL "no merging figures"
  ((tagged == 1)) || finish FAIL "chip not strapped to tagged blocks"
  ((forwarded > 0)) || finish FAIL "no neighbor block forwarded"
  ((breaks > 0)) || finish FAIL "no break block"
  summary+=", $forwarded neighbor blocks forwarded with $breaks break blocks,"
  summary+=" $whole of $events neighbor events whole"
fi

# The X check must have run and found every output known.
if [[ " $* " == *" +XCHECK "* ]]; then
  line=$(grep -m1 '^FIGURES xcheck_' "$log")
  [[ -n $line ]] || finish FAIL "no X-check figures"
  cycles=$(grep -o 'xcheck_cycles=[0-9]*' <<< "$line" | cut -d= -f2)
  unknown=$(grep -o 'xcheck_unknown=[0-9]*' <<< "$line" | cut -d= -f2)
  from=$(grep -o 'xcheck_from=[0-9]*' <<< "$line" | cut -d= -f2)
  before=$(grep -o 'xcheck_early=[0-9]*' <<< "$line" | cut -d= -f2)
  [[ -n $cycles && -n $unknown && -n $from && -n $before ]] ||
    finish FAIL "X-check figures not understood"
  ((cycles > 0)) || finish FAIL "no cycle checked"
  ((unknown == 0)) || finish FAIL "$unknown clk_per cycles with unknown outputs"
  summary="every output known in $cycles clk_per cycles from crossing $from (unknown in $before"
  summary+=" cycles before it), ${run:-crossings not reported}"
fi
finish PASS "$summary"

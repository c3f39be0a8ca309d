#!/usr/bin/env bash
# =============================================================================
# eqcheck_layout.sh : equivalence proofs of the routed layout blocks
# =============================================================================
# usage: eqcheck_layout.sh PNR_DIR CHIP_LIST LAYOUT_LIST BUDGET_S BLOCK..
#                          -- LIBERTY..
set -uo pipefail

pnr=$1 chip_list=$2 layout_list=$3 budget=$4
shift 4
blocks=()
while (($#)) && [[ $1 != -- ]]; do
  blocks+=("$1")
  shift
done
[[ ${1:-} == -- ]] && shift
libs=("$@")
here=$(dirname "$0")
equiv=$pnr/equiv
mkdir -p "$equiv"

# The region goes first, since the core column's proof rests on it.
ordered=()
for block in "${blocks[@]}"; do
  [[ $block == region ]] && ordered=(region "${ordered[@]}") || ordered+=("$block")
done

status=0
region_result=none
for block in "${ordered[@]}"; do
  start=$SECONDS
  results=$pnr/$block/results/asap7/$block/base
  netlist=$results/6_final.v
  log=$equiv/$block.txt
  rm -f "$log"

  if [[ ! -f $netlist ]]; then
    echo "$block: FAIL (no routed netlist $netlist)"
    status=1
    continue
  fi
  cells=$(grep -Ec '^ +[A-Za-z0-9_]+_ASAP7_[A-Za-z0-9_]+ ' "$netlist")

  # block proofs
  case $block in
    region)
      bash "$here/eqcheck_unit.sh" lroc_region "$chip_list" "$netlist" top - \
        "$equiv/region" "$budget" clk_bx - -- "${libs[@]}" > "$log" 2>&1
      ;;
    ccol)
      # The regions of the routed column are the region block's macro, so the
      # column base is proved with them as black boxes, and the region's own
      # proof in this run covers their cells.
      regions=$(grep -Ec '^ +lroc_region ' "$netlist")
      if grep -Eq '^module lroc_region\b' "$netlist"; then
        echo "eqcheck lroc_ccol: FAIL (regions not kept as macros)" > "$log"
        false
      elif ((regions != 384)); then
        echo "eqcheck lroc_ccol: FAIL ($regions region macros, expected 384)" > "$log"
        false
      elif [[ $region_result != PASS ]]; then
        echo "eqcheck lroc_ccol: FAIL (region macro not proved in this run)" > "$log"
        false
      else
        bash "$here/eqcheck_unit.sh" lroc_ccol "$chip_list" "$netlist" top - \
          "$equiv/ccol" "$budget" clk_bx lroc_region -- "${libs[@]}" > "$log" 2>&1
      fi
      ;;
    periphery)
      # The core columns are put back as black boxes at the cut, and trim_o and
      # inj_o, which only the columns drive, leave the reference.
      if python3 "$here/eqcheck_columns.py" "$results/1_2_yosys.v" "$netlist" \
        "$equiv/periphery_columns.v" > "$log" 2>&1; then
        REMOVED_PORTS="trim_o inj_o" bash "$here/eqcheck_unit.sh" lroc_top "$layout_list" \
          "$equiv/periphery_columns.v" all - "$equiv/periphery" "$budget" "clk_per clk_bx" \
          lroc_ccol -- "${libs[@]}" >> "$log" 2>&1
      else
        echo "eqcheck lroc_top: FAIL (column cut not undone)" >> "$log"
        false
      fi
      ;;
    *)
      echo "eqcheck $block: FAIL (unknown block)" > "$log"
      false
      ;;
  esac
  proof=$?

  result=PASS
  ((proof == 0)) || { result=FAIL; status=1; }
  [[ $block == region ]] && region_result=$result
  echo "$block: $result ($cells cells, $((SECONDS - start)) s, $(tail -1 "$log"))"
done
exit $status

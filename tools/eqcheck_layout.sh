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

status=0
for block in "${blocks[@]}"; do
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
      bash "$here/eqcheck_unit.sh" lroc_ccol "$chip_list" "$netlist" top - \
        "$equiv/ccol" "$budget" clk_bx - -- "${libs[@]}" > "$log" 2>&1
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
  echo "$block: $result ($cells cells, $((SECONDS - start)) s, $(tail -1 "$log"))"
done
exit $status

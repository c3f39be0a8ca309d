#!/usr/bin/env bash
# =============================================================================
# eqcheck_netlist.sh : equivalence proofs of the layout build's netlist
# =============================================================================
# usage: eqcheck_netlist.sh whole|units NET_DIR CHIP_LIST LAYOUT_LIST BUDGET_S
#                           -- LIBERTY..
set -uo pipefail

mode=$1 net=$2 chip_list=$3 layout_list=$4 budget=$5
shift 5
[[ ${1:-} == -- ]] && shift
libs=("$@")
here=$(dirname "$0")
periphery="lroc_rst lroc_phase lroc_cmd lroc_cfg lroc_trig lroc_mon lroc_evb lroc_stripe"
periphery+=" lroc_lane lroc_eoc lroc_lumi_sum lroc_lumi"

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
# The chip run builds the core column again from the column run's netlist. Its
# column is proved against that netlist, which is proved against the RTL, because
# the direct proof of the rebuilt column's drop sum against the RTL was not
# decided within the budget.
column_run="lroc_ccol=$net/ccol.v"

# top, file list, netlist, modules, stages, clocks, black boxes, gate module,
# name of the result line (+ for a blank)
region=("lroc_region $chip_list $net/region.v top $net/stages/region clk_bx - - -")
column=("lroc_ccol $chip_list $net/ccol.v top - clk_bx lroc_region - lroc_ccol+of+the+column+run")
case $mode in
  whole)
    proofs=("${region[@]}" "${column[@]}"
      "lroc_top $layout_list $net/chip.v all $net/stages/chip clk_per,clk_bx lroc_region $column_run -")
    ;;
  units)
    proofs=("${region[@]}" "${column[@]}"
      "lroc_ccol $chip_list $net/chip.v top - clk_bx lroc_region $column_run lroc_ccol+of+the+chip+run")
    for unit in $periphery; do
      list=$chip_list
      clocks=clk_per
      case $unit in
        lroc_cfg | lroc_trig | lroc_mon | lroc_evb | lroc_lumi_sum) list=$layout_list ;;
        lroc_rst) clocks=clk_bx ;;
        lroc_phase | lroc_eoc) clocks=clk_per,clk_bx ;;
      esac
      proofs+=("$unit $list $net/chip.v top - $clocks - - -")
    done
    proofs+=("lroc_top $layout_list $net/chip.v top - clk_per,clk_bx lroc_ccol,${periphery// /,} - -")
    ;;
  *)
    echo "eqcheck: unknown mode $mode"
    exit 2
    ;;
esac

status=0
for proof in "${proofs[@]}"; do
  read -r top list netlist modules stages clocks boxes gate name <<< "$proof"
  [[ $gate == - ]] && gate=
  [[ $name == - ]] && name=$top
  work=$net/eq/$mode/${name//+/_}
  GATE_MODULE=$gate PROOF_NAME=${name//+/ } bash "$here/eqcheck_unit.sh" "$top" "$list" \
    "$netlist" "$modules" "$stages" "$work" "$budget" "${clocks//,/ }" "${boxes//,/ }" \
    -- "${libs[@]}" || status=1
done
exit $status

# =============================================================================
# lroc_periphery.sdc : periphery layout clocks and column port budgets
# =============================================================================

# -----------------------------------------------------------------------------
# Chip clocks and ports
# -----------------------------------------------------------------------------
# The pixel-facing ports belong to the columns, so the chip's own lists find
# none of them here.
source [file join [file dirname [file normalize [info script]]] lroc.sdc]

# -----------------------------------------------------------------------------
# Column ports
# -----------------------------------------------------------------------------
# Each budget is the share of the period that lroc_ccol.sdc leaves outside the
# column, so the column and the periphery together fill one period. The column
# drives its clk_per outputs straight from flops, so those arrive with the
# chip's port share instead of the column's looser one.
set bx_period    [expr {10 * $per_period}]
set col_per_max  [expr {0.8 * $per_period}]
set col_per_min  [expr {0.02 * $per_period}]
set col_bx_max   [expr {0.8 * $bx_period}]
set col_bx_min   [expr {0.01 * $bx_period}]

set col_per_outputs [get_ports -quiet {col*_inj_pulse col*_cw_i* col*_latency_eff* col*_col_masked}]
set col_per_inputs  [get_ports -quiet {col*_done col*_loss_sum* col*_stall col*_rvalid col*_rdata*}]
set col_bx_outputs  [get_ports -quiet {col*_rst_bx col*_rst_any_bx col*_col_index* col*_m_hit_ready
                                       col*_m_mk_ready}]
set col_bx_inputs   [get_ports -quiet {col*_m_hit_valid col*_m_hit_data* col*_m_mk_valid
                                       col*_m_mk_data*}]

if {[llength $col_per_outputs] > 0} {
  set_output_delay -clock clk_per -max $col_per_max $col_per_outputs
  set_output_delay -clock clk_per -min $col_per_min $col_per_outputs
  set_output_delay -clock clk_bx  -max $col_bx_max  $col_bx_outputs
  set_output_delay -clock clk_bx  -min $col_bx_min  $col_bx_outputs
  set_input_delay  -clock clk_per -max $io_max      $col_per_inputs
  set_input_delay  -clock clk_per -min $col_per_min $col_per_inputs
  set_input_delay  -clock clk_bx  -max $col_bx_max  $col_bx_inputs
  set_input_delay  -clock clk_bx  -min $col_bx_min  $col_bx_inputs
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $col_per_inputs $col_bx_inputs]
  set_load 2.0 [concat $col_per_outputs $col_bx_outputs]
}

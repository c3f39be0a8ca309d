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
# The clk_per ports share the windows of lroc.sdc between periphery, wire to
# the farthest column and column. The periphery keeps 500 ps for the column
# inputs, 2,000 ps for done and the read data and 1,000 ps for the loss and hit
# sums and stall.
# The column keeps 500 ps of each, as lroc_ccol.sdc gives it, and the wire the
# rest. The injection strobe is not captured on the way and keeps a single
# period. The clk_bx ports share one crossing as before.
set bx_period    [expr {10 * $per_period}]
set col_share    [expr {0.2 * $per_period}]
set read_share   [expr {0.8 * $per_period}]
set count_share  [expr {0.4 * $per_period}]
set col_in_max   [expr {2 * $per_period - $io_max}]
set col_read_max [expr {3 * $per_period - $read_share}]
set col_cnt_max  [expr {2 * $per_period - $count_share}]
set col_per_min  [expr {0.02 * $per_period}]
set col_bx_max   [expr {0.8 * $bx_period}]
set col_bx_min   [expr {0.01 * $bx_period}]

set col_inj_outputs [get_ports -quiet {col*_inj_pulse}]
set col_per_outputs [get_ports -quiet {col*_cw_i* col*_latency_eff* col*_col_masked}]
set col_read_inputs [get_ports -quiet {col*_done col*_rvalid col*_rdata*}]
set col_cnt_inputs  [get_ports -quiet {col*_loss_sum* col*_hit_sum* col*_stall}]
set col_bx_outputs  [get_ports -quiet {col*_rst_bx col*_rst_any_bx col*_col_index* col*_m_hit_ready
                                       col*_m_mk_ready}]
set col_bx_inputs   [get_ports -quiet {col*_m_hit_valid col*_m_hit_data* col*_m_mk_valid
                                       col*_m_mk_data*}]

if {[llength $col_per_outputs] > 0} {
  set_output_delay -clock clk_per -max [expr {$per_period - $col_share}] $col_inj_outputs
  set_output_delay -clock clk_per -min $col_per_min $col_inj_outputs
  set_output_delay -clock clk_per -max $col_in_max   $col_per_outputs
  set_output_delay -clock clk_per -min $col_per_min  $col_per_outputs
  set_multicycle_path -setup 2 -to $col_per_outputs
  set_multicycle_path -hold  1 -to $col_per_outputs
  set_input_delay  -clock clk_per -max $col_read_max $col_read_inputs
  set_input_delay  -clock clk_per -min $col_per_min  $col_read_inputs
  set_multicycle_path -setup 3 -from $col_read_inputs
  set_multicycle_path -hold  2 -from $col_read_inputs
  set_input_delay  -clock clk_per -max $col_cnt_max  $col_cnt_inputs
  set_input_delay  -clock clk_per -min $col_per_min  $col_cnt_inputs
  set_multicycle_path -setup 2 -from $col_cnt_inputs
  set_multicycle_path -hold  1 -from $col_cnt_inputs
  set_output_delay -clock clk_bx  -max $col_bx_max  $col_bx_outputs
  set_output_delay -clock clk_bx  -min $col_bx_min  $col_bx_outputs
  set_input_delay  -clock clk_bx  -max $col_bx_max  $col_bx_inputs
  set_input_delay  -clock clk_bx  -min $col_bx_min  $col_bx_inputs
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
    [concat $col_read_inputs $col_cnt_inputs $col_bx_inputs]
  set_load 2.0 [concat $col_inj_outputs $col_per_outputs $col_bx_outputs]
}

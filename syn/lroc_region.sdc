# =============================================================================
# lroc_region.sdc : region clocks and port budgets
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
# The injection strobe passes the region on clk_per, a virtual clock here.
set per_period 2500
set bx_period  [expr {10 * $per_period}]

create_clock -name clk_bx  -period $bx_period [get_ports clk_bx]
create_clock -name clk_per -period $per_period

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The other ports face the column base. Their share leaves room for the
# column's fan-out and priority tree, which the column run times in full.
set per_max [expr {0.2 * $per_period}]
set per_min [expr {0.02 * $per_period}]
set bx_max  [expr {0.2 * $bx_period}]
set bx_min  [expr {0.01 * $bx_period}]

set per_inputs  [get_ports {inj_pulse}]
set per_outputs [get_ports {inj_o*}]
set bx_inputs   [delete_from_list [all_inputs -no_clocks] $per_inputs]
set bx_outputs  [delete_from_list [all_outputs] $per_outputs]

set_input_delay  -clock clk_per -max $per_max $per_inputs
set_input_delay  -clock clk_per -min $per_min $per_inputs
set_output_delay -clock clk_per -max $per_max $per_outputs
set_output_delay -clock clk_per -min $per_min $per_outputs
set_input_delay  -clock clk_bx  -max $bx_max  $bx_inputs
set_input_delay  -clock clk_bx  -min $bx_min  $bx_inputs
set_output_delay -clock clk_bx  -max $bx_max  $bx_outputs
set_output_delay -clock clk_bx  -min $bx_min  $bx_outputs

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# =============================================================================
# lroc_ccol.sdc : core column clocks and port budgets
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
# clk_per is virtual here. It launches the control word and captures the
# column's status. Those ports cross the wire to the periphery in windows of two
# or three clk_per periods (lroc.sdc), of which the column keeps 500 ps, so they
# get the chip's port share of one period. The injection strobe passes the
# column to inj_o and keeps the usual share.
set per_period 2500
set bx_period  [expr {10 * $per_period}]

create_clock -name clk_bx  -period $bx_period [get_ports clk_bx]
create_clock -name clk_per -period $per_period

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
set per_max   [expr {0.2 * $per_period}]
set per_min   [expr {0.02 * $per_period}]
set cross_max [expr {0.8 * $per_period}]
set bx_max    [expr {0.2 * $bx_period}]
set bx_min    [expr {0.01 * $bx_period}]

set per_inputs    [get_ports {inj_pulse}]
set per_outputs   [get_ports {inj_o*}]
set cross_inputs  [get_ports {cw_i* latency_eff* col_masked}]
set cross_outputs [get_ports {done loss_sum* hit_sum* stall rvalid rdata*}]
set bx_inputs     [get_ports {rst_bx rst_any_bx col_index* disc_i* m_hit_ready m_mk_ready}]
set bx_outputs    [get_ports {trim_o* m_hit_valid m_hit_data* m_mk_valid m_mk_data*}]

set_input_delay  -clock clk_per -max $per_max   $per_inputs
set_input_delay  -clock clk_per -min $per_min   $per_inputs
set_output_delay -clock clk_per -max $per_max   $per_outputs
set_output_delay -clock clk_per -min $per_min   $per_outputs
set_input_delay  -clock clk_per -max $cross_max $cross_inputs
set_input_delay  -clock clk_per -min $per_min   $cross_inputs
set_output_delay -clock clk_per -max $cross_max $cross_outputs
set_output_delay -clock clk_per -min $per_min   $cross_outputs
set_input_delay  -clock clk_bx  -max $bx_max    $bx_inputs
set_input_delay  -clock clk_bx  -min $bx_min    $bx_inputs
set_output_delay -clock clk_bx  -max $bx_max    $bx_outputs
set_output_delay -clock clk_bx  -min $bx_min    $bx_outputs

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

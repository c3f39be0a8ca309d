# =============================================================================
# lroc.sdc : chip clocks and port delays
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
# clk_bx is the PLL's divide-by-ten output with rising edges on clk_per edges,
# so the two clocks are timed as one synchronous pair. Every path between them
# then gets one clk_per period, which is what the design's crossing rule keeps.
set per_period 2500

create_clock -name clk_per -period $per_period [get_ports clk_per]
create_generated_clock -name clk_bx -source [get_ports clk_per] -divide_by 10 \
  [get_ports clk_bx]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Outputs in the clk_bx domain are driven from clk_per flops, so every port
# budget is a share of the clk_per period.
set io_max [expr {0.2 * $per_period}]
set io_min [expr {0.02 * $per_period}]

set bx_inputs   [get_ports {rst_per_n rst_bx_n cmd_i* disc_i*}]
set bx_outputs  [get_ports {trim_o* lane_o* busy_o}]
set per_outputs [get_ports {inj_o*}]

set_input_delay  -clock clk_bx  -max $io_max $bx_inputs
set_input_delay  -clock clk_bx  -min $io_min $bx_inputs
set_output_delay -clock clk_bx  -max $io_max $bx_outputs
set_output_delay -clock clk_bx  -min $io_min $bx_outputs
set_output_delay -clock clk_per -max $io_max $per_outputs
set_output_delay -clock clk_per -min $io_min $per_outputs

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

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

set bx_inputs   [get_ports {rst_per_n rst_bx_n cmd_i* merge_i* chip_id_i* tagged_i disc_i*}]
set bx_outputs  [get_ports {trim_o* lane_o* busy_o}]
set per_outputs [get_ports {inj_o*}]

set_input_delay  -clock clk_bx  -max $io_max $bx_inputs
set_input_delay  -clock clk_bx  -min $io_min $bx_inputs
set_output_delay -clock clk_bx  -max $io_max $bx_outputs
set_output_delay -clock clk_bx  -min $io_min $bx_outputs
set_output_delay -clock clk_per -max $io_max $per_outputs
set_output_delay -clock clk_per -min $io_min $per_outputs

# -----------------------------------------------------------------------------
# Core column crossings
# -----------------------------------------------------------------------------
# The farthest column base lies about 6.4 mm of wire from the periphery, more
# than one clk_per period can carry. The periphery therefore writes the column
# inputs at the end of phase 7 and holds them to the crossing edge (two
# periods), reads done and the read data in phase 2 (three periods), and takes
# the loss and hit sums and stall in phase 1 (two periods). The bound checkers
# assert that the launching flops hold still in these windows.
set col_inputs [get_pins -quiet -hierarchical {*u_ccol/cw_i* *u_ccol/latency_eff*
                                                *u_ccol/col_masked}]
set col_reads  [get_pins -quiet -hierarchical {*u_ccol/done *u_ccol/rvalid *u_ccol/rdata*}]
set col_counts [get_pins -quiet -hierarchical {*u_ccol/loss_sum* *u_ccol/hit_sum* *u_ccol/stall}]

if {[llength $col_inputs] > 0} {
  set_multicycle_path -setup -start 2 -through $col_inputs
  set_multicycle_path -hold  -start 1 -through $col_inputs
  set_multicycle_path -setup -end   3 -through $col_reads
  set_multicycle_path -hold  -end   2 -through $col_reads
  set_multicycle_path -setup -end   2 -through $col_counts
  set_multicycle_path -hold  -end   1 -through $col_counts
}

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

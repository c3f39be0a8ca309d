# =============================================================================
# ccol_pre_cts.tcl : core column reset delays and clock alignment
# =============================================================================
# Reading the constraints again for the reset delays makes clk_per anew, so
# it is aligned again behind them.
set hook_dir [file dirname [file normalize [info script]]]
source [file join [file dirname $hook_dir] pnr reset_delays.tcl]
source [file join $hook_dir ccol_clocks.tcl]

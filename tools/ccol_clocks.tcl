# =============================================================================
# ccol_clocks.tcl : core column clk_per aligned with its clock tree
# =============================================================================
# clk_per takes the arrival of clk_bx at the column's registers as its
# latency, at every step from here on.
align_virtual_clocks -follow -clock clk_bx clk_per

# =============================================================================
# reset_delays.tcl : reset port delays before clock tree synthesis
# =============================================================================
set reset_ports_timed 1
source [file join [file dirname [file normalize [info script]]] lroc_layout.sdc]

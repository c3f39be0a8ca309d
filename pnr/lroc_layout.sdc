# =============================================================================
# lroc_layout.sdc : layout constraints of the region and periphery blocks
# =============================================================================

# -----------------------------------------------------------------------------
# Constraints of synthesis
# -----------------------------------------------------------------------------
# The flow reads a copy of this file at first and the file itself later, so the
# folder comes from SDC_FILE while that is set.
if {[info exists ::env(SDC_FILE)]} {
  set layout_dir [file dirname [file normalize $::env(SDC_FILE)]]
} else {
  set layout_dir [file dirname [file normalize [info script]]]
}
set syn_dir [file join [file dirname $layout_dir] syn]

switch [current_design] {
  lroc_region { source [file join $syn_dir lroc_region.sdc] }
  lroc_ccol   { source [file join $syn_dir lroc_ccol.sdc] }
  lroc_top    { source [file join $syn_dir lroc_periphery.sdc] }
  default     { error "no constraints for [current_design]" }
}

# -----------------------------------------------------------------------------
# Reset ports
# -----------------------------------------------------------------------------
# Reset nets stay unbuffered until placement, so their port delays are left out
# until the hook before clock tree synthesis reads this file again.
if {![info exists reset_ports_timed] || !$reset_ports_timed} {
  foreach clock [all_clocks] {
    unset_input_delay -clock $clock [get_ports -quiet rst*]
  }
}

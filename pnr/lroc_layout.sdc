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
# Core column ports
# -----------------------------------------------------------------------------
# The discriminators are asynchronous, and each feeds the synchronizer of its
# own region from a front end over that region. Their minimum delay is
# therefore counted from clk_bx at that region's clock pin. Counted from the
# clock port, it would have the hold repair cover the column's whole clock tree
# with buffers on every pixel input.
if {[current_design] eq "lroc_ccol"} {
  set pixel_rows 192
  set region_clocks [dict create]
  foreach cell [get_cells *] {
    if {[get_property $cell ref_name] ne "lroc_region"} {
      continue
    }
    if {![regexp {g_rrow\\?\[(\d+)\\?\]\.g_rcol\\?\[(\d+)\\?\]} [get_full_name $cell] -> row col]} {
      error "region [get_full_name $cell] has no row and column in its name"
    }
    foreach pin [get_pins -of_objects $cell] {
      if {[get_property $pin lib_pin_name] eq "clk_bx"} {
        dict set region_clocks $row,$col $pin
      }
    }
  }

  set disc_ports [get_ports disc_i*]
  foreach port $disc_ports {
    if {![regexp {\[(\d+)\]$} [get_full_name $port] -> pixel]} {
      error "discriminator port [get_full_name $port] has no index"
    }
    set region [expr {$pixel % $pixel_rows / 2}],[expr {$pixel / $pixel_rows / 2}]
    if {![dict exists $region_clocks $region]} {
      error "no region clock pin for [get_full_name $port]"
    }
    unset_input_delay -min -clock clk_bx $port
    set_input_delay -min -clock clk_bx -reference_pin [dict get $region_clocks $region] \
      $bx_min $port
  }
  if {[llength $disc_ports] != 1536} {
    error "[llength $disc_ports] discriminator ports, expected 1536"
  }

  # The column keeps 500 ps of each window on these ports, from an ideal
  # clk_per. That budget assumes that the chip's clock reaches the column's
  # registers when it reaches the periphery's, so the delays count from clk_bx
  # at a register of the column base (cw_reg), restated on clk_bx with the
  # same 500 ps before and after its edge. Counted from the clock port, the
  # column's own tree (over 500 ps across this die) would spend the whole share.
  set base_registers {}
  foreach cell [get_cells cw_reg*] {
    lappend base_registers [list [get_full_name $cell] $cell]
  }
  if {[llength $base_registers] == 0} {
    error "no control word register in the column base"
  }
  lassign [lindex [lsort -index 0 $base_registers] 0] base_name base_register
  set base_clock {}
  foreach pin [get_pins -of_objects $base_register] {
    if {[get_property $pin lib_pin_name] eq "CLK"} {
      set base_clock $pin
    }
  }
  if {$base_clock eq ""} {
    error "no clock pin on $base_name"
  }

  set cross_window_max [expr {$bx_period - $per_period + $cross_max}]
  unset_input_delay  -clock clk_per $cross_inputs
  unset_output_delay -clock clk_per $cross_outputs
  set_input_delay  -clock clk_bx -reference_pin $base_clock -max $cross_window_max $cross_inputs
  set_input_delay  -clock clk_bx -reference_pin $base_clock -min $per_min $cross_inputs
  set_output_delay -clock clk_bx -reference_pin $base_clock -max $cross_window_max $cross_outputs
  set_output_delay -clock clk_bx -reference_pin $base_clock -min $per_min $cross_outputs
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

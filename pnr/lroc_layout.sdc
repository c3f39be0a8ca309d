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
# Discriminator inputs of the core column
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

# =============================================================================
# checks.tcl : routed nets, router violations and slack per corner
# =============================================================================
set block [ord::get_db_block]
set checks [open [file join $::env(REPORTS_DIR) checks.txt] w]

# -----------------------------------------------------------------------------
# Routed nets
# -----------------------------------------------------------------------------
# Nets with fewer than two pins need no wire.
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $checks "nets [expr {$signal_nets - $unrouted_nets}] $signal_nets"

# -----------------------------------------------------------------------------
# Router violations
# -----------------------------------------------------------------------------
set drc_file [file join $::env(REPORTS_DIR) 5_route_drc.rpt]
if {[file exists $drc_file]} {
  set drc_report [open $drc_file r]
  set drc_text [read $drc_report]
  close $drc_report
  set violations [regexp -all -line {^\s*violation type:} $drc_text]

  # a report with text but no violation found in it is not understood
  if {$violations == 0 && [string trim $drc_text] ne ""} {
    puts $checks "drc report not understood"
  } else {
    puts $checks "drc $violations"
  }
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Every port but a clock needs a minimum and a maximum delay. The constraints
# are written out and read back, because the timer keeps no list of them. A
# delay written without -min or -max holds for both.
set sdc_copy [file join $::env(REPORTS_DIR) checks_ports.sdc]
write_sdc -no_timestamp $sdc_copy
set sdc_file [open $sdc_copy r]
set sdc_text [read $sdc_file]
close $sdc_file
array set port_delays {}
foreach line [split [string map {"\\\n" " "} $sdc_text] "\n"] {
  if {![regexp {^set_(input|output)_delay\s} $line]} {
    continue
  }
  if {![regexp {\[get_ports \{([^\}]*)\}\]} $line -> names] &&
      ![regexp {\[get_ports ([^\s\]]+)\]} $line -> names]} {
    continue
  }
  set kinds {min max}
  if {[string first " -min" $line] >= 0} {
    set kinds min
  } elseif {[string first " -max" $line] >= 0} {
    set kinds max
  }
  foreach name $names {
    foreach kind $kinds {
      set port_delays($name,$kind) 1
    }
  }
}
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set timed_ports 0
set data_ports 0
foreach port [$block getBTerms] {
  set name [$port getName]
  if {[$port getSigType] in {POWER GROUND} || $name in $clock_ports} {
    continue
  }
  incr data_ports
  if {[info exists port_delays($name,min)] && [info exists port_delays($name,max)]} {
    incr timed_ports
  }
}
puts $checks "ports $timed_ports $data_ports"

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $checks [format "setup %s %.1f" $corner [sta::worst_slack -max -corner $corner]]
  puts $checks [format "hold %s %.1f" $corner [sta::worst_slack -min -corner $corner]]
}
close $checks

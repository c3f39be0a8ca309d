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
# Slack per corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $checks [format "setup %s %.1f" $corner [sta::worst_slack -max -corner $corner]]
  puts $checks [format "hold %s %.1f" $corner [sta::worst_slack -min -corner $corner]]
}
close $checks

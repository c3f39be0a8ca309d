# =============================================================================
# column_ports.tcl : core column pins of the periphery as block ports
# =============================================================================
# The core columns are empty modules in the periphery netlist, so the nets at
# their pins are left open when the design is flattened. Each such net that
# reaches a periphery cell is given a port named after the column and pin
# (col0_m_hit_data[5]), and the pixel-facing ports, which reach no cell, are
# removed.
set block [ord::get_db_block]

# -----------------------------------------------------------------------------
# Column instances in the netlist
# -----------------------------------------------------------------------------
set netlist_file [open [file join $::env(RESULTS_DIR) 1_2_yosys.v] r]
set netlist [read $netlist_file]
close $netlist_file

set column_ports 0
set instances [regexp -all -inline {lroc_ccol\s+(\S+)\s+\(([^;]*)\);} $netlist]
if {[llength $instances] == 0} {
  error "no core column instance in the periphery netlist"
}

foreach {match instance connections} $instances {
  if {![regexp {g_col\[(\d+)\]} $instance -> column]} {
    error "unexpected core column instance $instance"
  }
  foreach {pin_match pin bits} [regexp -all -inline {\.(\w+)\(([^()]*)\)} $connections] {
    set bits [split [string trim $bits " \{\}\n"] ","]
    set width [llength $bits]
    set index $width
    foreach bit $bits {
      incr index -1
      set net_name [string trim [string trimleft [string trim $bit] "\\"]]
      if {$net_name eq "" || [regexp {^\d+'} $net_name]} {
        continue
      }
      set net [$block findNet $net_name]
      if {$net eq "NULL" || [llength [$net getBTerms]] > 0 || [llength [$net getITerms]] == 0} {
        continue
      }

      # ports
      set driven 0
      foreach iterm [$net getITerms] {
        if {[$iterm getIoType] eq "OUTPUT"} {
          set driven 1
        }
      }
      set port_name "col${column}_${pin}"
      if {$width > 1} {
        append port_name "\[$index\]"
      }
      set port [odb::dbBTerm_create $net $port_name]
      $port setSigType SIGNAL
      $port setIoType [expr {$driven ? "OUTPUT" : "INPUT"}]
      incr column_ports
    }
  }
}

# -----------------------------------------------------------------------------
# Pixel-facing ports
# -----------------------------------------------------------------------------
set open_ports 0
foreach port [$block getBTerms] {
  set net [$port getNet]
  if {[$net getSigType] eq "SIGNAL" && [llength [$net getITerms]] == 0} {
    odb::dbBTerm_destroy $port
    incr open_ports
  }
}
puts "column ports: $column_ports added, $open_ports open ports removed"

# -----------------------------------------------------------------------------
# Constraints
# -----------------------------------------------------------------------------
source [file join [file dirname [file normalize [info script]]] lroc_layout.sdc]

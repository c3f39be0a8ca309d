# =============================================================================
# synth.tcl : synthesis of the region, core column or chip
# =============================================================================

# the lower netlist is "-" for the region
lassign $argv unit out_dir file_list sdc_file lower_netlist
set lib_files [lrange $argv 5 end]

# inner stages for the equivalence checker, one folder per unit
set stages_args {}
if {[info exists env(SYN_STAGES)] && $env(SYN_STAGES) ne ""} {
  set stages_args [list -stages $env(SYN_STAGES)/$unit]
}

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------
# The region's netlist goes into the column, and the column's into the chip.
# Periphery units stay as modules so that each one's area can be reported.
# The periphery unit is the two-column top of the layout with the core columns
# as black boxes.
array set unit_top {
  region    lroc_region
  ccol      lroc_ccol
  chip      lroc_top
  periphery lroc_top
}
set periphery_units {
  lroc_rst lroc_phase lroc_cmd lroc_cfg lroc_trig lroc_mon lroc_evb
  lroc_stripe lroc_lane lroc_eoc lroc_lumi_sum lroc_lumi
}

if {![info exists unit_top($unit)]} {
  error "unknown unit $unit"
}
set top $unit_top($unit)

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
foreach lib_file $lib_files {
  read_liberty $lib_file
}
# the platform's barred cells
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

if {[info exists env(NPROC)]} {
  set_thread_count $env(NPROC)
}

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# A nested list (-f) is read in place, and a parameter (-GNAME=VALUE) is
# given to the chip top only, since the region and the column have none.
proc read_file_list {path} {
  set include_dirs {}
  set sources {}
  set parameters {}
  set list_file [open $path r]
  foreach line [split [read $list_file] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.+)$} $line -> dir]} {
      lappend include_dirs $dir
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lassign [read_file_list $nested] more_dirs more_sources more_parameters
      lappend include_dirs {*}$more_dirs
      lappend sources {*}$more_sources
      lappend parameters {*}$more_parameters
    } elseif {[regexp {^-G(\w+=\S+)$} $line -> parameter]} {
      lappend parameters $parameter
    } elseif {[string match {[-+]*} $line]} {
      error "$path: option not handled here: $line"
    } else {
      lappend sources $line
    }
  }
  close $list_file
  return [list $include_dirs $sources $parameters]
}

lassign [read_file_list $file_list] include_dirs sources parameters

set read_args [list -top $top]
foreach dir $include_dirs {
  lappend read_args -include $dir
}
if {$unit eq "chip"} {
  foreach parameter $parameters {
    lappend read_args -parameter $parameter
  }
}

# The RTL only fills in what the lower unit's netlist does not define.
if {$unit eq "periphery"} {
  read_rtl {*}$read_args -parameter N_COL=2 -blackbox lroc_ccol {*}$sources
} elseif {$lower_netlist eq "-"} {
  read_rtl {*}$read_args {*}$sources
} else {
  foreach source $sources {
    lappend read_args -library_file $source
  }
  if {$unit eq "chip"} {
    lappend read_args -blackbox lroc_region
  }
  read_rtl {*}$read_args $lower_netlist
}

# -----------------------------------------------------------------------------
# Hierarchy and rules
# -----------------------------------------------------------------------------
# Each kept module is built once, with the ports of its text, so the column's
# col_index stays a port and one netlist serves all 32 columns.
switch $unit {
  ccol {
    set_keep_hierarchy -ports lroc_region
  }
  chip {
    set_keep_hierarchy -ports lroc_ccol {*}$periphery_units
  }
}
set_design_rules -same_polarity -no_loops

# The pixel-facing outputs of the periphery unit are driven by the columns
# alone.
if {$unit eq "periphery"} {
  remove_ports {trim_o inj_o}
}

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
read_sdc $sdc_file
synthesize {*}$stages_args

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
write_netlist $out_dir/$unit.v
write_register_record $out_dir/$unit.registers.tsv

report_results > $out_dir/$unit.results.txt
report_estimate -path_count 4 > $out_dir/$unit.estimate.txt
report_cell_usage > $out_dir/$unit.cells.txt
report_design_area > $out_dir/$unit.area.txt

foreach clock [all_clocks] {
  set name [get_name $clock]
  report_checks -path_count 10 -to $clock > $out_dir/$unit.paths.$name.txt
}

# The RAM macros are timed by the arcs of their own Liberty file, so the worst
# paths out of and into them are listed apart.
set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fakeram*"]
if {[llength $macros] > 0} {
  report_checks -path_count 10 -from $macros > $out_dir/$unit.paths.macro_out.txt
  report_checks -path_count 10 -to $macros > $out_dir/$unit.paths.macro_in.txt
}

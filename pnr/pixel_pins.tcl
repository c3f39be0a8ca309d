# =============================================================================
# pixel_pins.tcl : core column pixel ports over their region macros
# =============================================================================
# The pixel front ends sit over their own region, so each disc_i, inj_o and
# trim_o port is placed as a pin on M7 over the region macro that it joins,
# which leaves M6 and M7 free. Its wire then drops next to the macro pin, where
# from the die edge it would cross the array.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]

set pin_layer    M7
set pin_width    0.032
set pin_length   0.128
set edge_inset   0.5
set side_inset   2.0
set lane_step    0.128
set top_step     0.4
set lane_count   8
set pixel_ports  {^(disc_i|inj_o|trim_o)\[}
set pixel_count  10752

# -----------------------------------------------------------------------------
# Tracks of the pin layer
# -----------------------------------------------------------------------------
set tracks [[$block findTrackGrid [$tech findLayer $pin_layer]] getGridX]
set track_origin [expr {double([lindex $tracks 0]) / $dbu}]
set track_pitch [expr {double([lindex $tracks 1] - [lindex $tracks 0]) / $dbu}]

# -----------------------------------------------------------------------------
# Pin offsets within the region
# -----------------------------------------------------------------------------
# Each pin moves in from the nearest edge of the region and keeps its place
# along that edge. Pins of one edge take lanes in turn, so that neighbours along
# the edge stand at different depths: two lanes on the top and bottom edges
# (M5 pins), lane_count on the side edges (M4 pins), whose pins share a track.
set master [[ord::get_db] findMaster lroc_region]
if {$master eq "NULL"} {
  error "no lroc_region master"
}
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]

set edge_pins {}
foreach mterm [$master getMTerms] {
  set name [$mterm getName]
  if {![regexp $pixel_ports $name]} {
    continue
  }
  set box [$mterm getBBox]
  set x [expr {([$box xMin] + [$box xMax]) / 2.0 / $dbu}]
  set y [expr {([$box yMin] + [$box yMax]) / 2.0 / $dbu}]
  set edges [list [list $y bottom $x] [list [expr {$height - $y}] top $x] \
                  [list $x left $y] [list [expr {$width - $x}] right $y]]
  lassign [lindex [lsort -real -index 0 $edges] 0] distance edge along
  lappend edge_pins [list $along $edge $name]
}

foreach edge {bottom top left right} {
  set lane 0
  foreach pin [lsort -real -index 0 $edge_pins] {
    lassign $pin along pin_edge name
    if {$pin_edge ne $edge} {
      continue
    }
    if {$edge in {bottom top}} {
      set inset [expr {$edge_inset + ($lane % 2) * $top_step}]
    } else {
      set inset [expr {$side_inset + ($lane % $lane_count) * $lane_step}]
    }
    switch $edge {
      bottom { set offset($name) [list $along $inset] }
      top    { set offset($name) [list $along [expr {$height - $inset}]] }
      left   { set offset($name) [list $inset $along] }
      right  { set offset($name) [list [expr {$width - $inset}] $along] }
    }
    incr lane
  }
}

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
set placed 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "lroc_region"} {
    continue
  }
  if {[$inst getOrient] ne "R0"} {
    error "region [$inst getName] is not in R0"
  }
  lassign [$inst getOrigin] origin_x origin_y
  set shapes {}
  foreach iterm [$inst getITerms] {
    set name [[$iterm getMTerm] getName]
    set net [$iterm getNet]
    if {![info exists offset($name)] || $net eq "NULL"} {
      continue
    }
    set ports [$net getBTerms]
    if {[llength $ports] != 1} {
      error "[$inst getName]/$name joins [llength $ports] ports"
    }
    set port [[lindex $ports 0] getName]
    if {![regexp $pixel_ports $port]} {
      error "[$inst getName]/$name joins port $port"
    }

    # pin on the nearest track, clear of the pins placed before
    lassign $offset($name) x y
    set x [expr {double($origin_x) / $dbu + $x}]
    set y [expr {double($origin_y) / $dbu + $y}]
    set track [expr {round(($x - $track_origin) / $track_pitch)}]
    set x [expr {$track_origin + $track * $track_pitch}]
    foreach shape $shapes {
      lassign $shape other_track other_y
      if {abs($track - $other_track) < 2 && abs($y - $other_y) < 2 * $pin_length} {
        error "pins of $port and a neighbour overlap in [$inst getName]"
      }
    }
    lappend shapes [list $track $y]
    place_pin -pin_name $port -layer $pin_layer -location [list $x $y] \
      -pin_size [list $pin_width $pin_length]
    incr placed
  }
}

if {$placed != $pixel_count} {
  error "placed $placed pixel ports over the regions, expected $pixel_count"
}
puts "pixel ports: $placed placed on $pin_layer over their regions"

# Pins of the global buffer on the left and right edges of the port band. A pin
# above or below the band would need a horizontal wire past a line of macros.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# PORT BAND
# It lies between the top of group 1 and the bottom of group 2.
set band_ly {}
set band_uy {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_group\\?\[(\d+)\\?\]} $name -> group]} {
    continue
  }
  set box [$inst getBBox]
  if {$group == 1} {
    set top [expr {[$box yMax] / double($dbu)}]
    if {$band_ly eq "" || $top > $band_ly} {
      set band_ly $top
    }
  } elseif {$group == 2} {
    set bottom [expr {[$box yMin] / double($dbu)}]
    if {$band_uy eq "" || $bottom < $band_uy} {
      set band_uy $bottom
    }
  }
}
if {$band_ly eq "" || $band_uy eq "" || $band_uy <= $band_ly} {
  error "glb_pins: no port band between groups 1 and 2"
}

# SIDES
# The request, grant and valid pins stay together on the left, because the
# arbiters take a request to its grant and conflict flag within one cycle.
# The data buses are split by halves.
set widths [dict create]
foreach term [$block getBTerms] {
  set name [$term getName]
  if {[regexp {^(\w+)\[(\d+)\]$} $name -> bus bit]} {
    if {![dict exists $widths $bus] || [dict get $widths $bus] <= $bit} {
      dict set widths $bus [expr {$bit + 1}]
    }
  }
}
set left {}
set right {}
foreach term [$block getBTerms] {
  if {[$term getSigType] in {POWER GROUND}} {
    continue
  }
  set name [$term getName]
  if {[regexp {^(wdata|rdata)\[(\d+)\]$} $name -> bus bit] && 2 * $bit >= [dict get $widths $bus]} {
    lappend right $name
  } else {
    lappend left $name
  }
}

# Two microns inside the band keep the pins off the halo rows of the macros.
set low [expr {$band_ly + 2.0}]
set high [expr {$band_uy - 2.0}]
set_io_pin_constraint -pin_names $left -region "left:$low-$high"
set_io_pin_constraint -pin_names $right -region "right:$low-$high"
puts "glb_pins: [llength $left] pins left and [llength $right] right, between $low and $high um"

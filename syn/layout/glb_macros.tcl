# Macros of the global buffer, placed as four stacked lines of bank pairs.
# Groups 0 and 1 share the two lines below the port band and groups 2 and 3
# the two above it, each group taking the left or right half of both lines,
# so that its four channels face one band of free rows between the lines.
# A run limited to M5 cannot lay a horizontal wire over a macro, so every
# channel opens onto a band, and the traffic to the port side runs vertically.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap [expr {2 * max($halo_x, $halo_y)}]
set channel 36.0
set pair_gap 20.0
set margin 10.0
set min_band 40.0

# MACROS BY GROUP, BANK AND ROW
set macros {}
set groups 1
set banks 1
set rows 1
set width 0
set height 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  # The netlist may keep the brackets of the generate names escaped.
  if {![regexp {g_group\\?\[(\d+)\\?\].*g_bank\\?\[(\d+)\\?\].*g_row\\?\[(\d+)\\?\]} $name -> group bank row]} {
    error "glb_macros: macro $name is not a bank macro of a group"
  }
  lappend macros [list $group $bank $row $name]
  set groups [expr {max($groups, $group + 1)}]
  set banks [expr {max($banks, $bank + 1)}]
  set rows [expr {max($rows, $row + 1)}]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
}
if {$groups != 4 || $banks % 4 != 0} {
  error "glb_macros: the stack is laid out for four groups of pairs of pairs, and found $groups groups of $banks banks"
}

# LINE AND BAND SIZES
# The port band takes three sevenths of the free height and each outer band
# two, because the port band also carries the pins and the cross to all four
# groups.
set pairs [expr {($banks + 1) / 2}]
set pair_width [expr {2 * $width + $channel}]
set line_width [expr {$pairs * $pair_width + ($pairs - 1) * $pair_gap}]
set line_height [expr {$rows * $height + ($rows - 1) * $gap}]
set free [expr {($core_uy - $core_ly) - 2 * $margin - $groups * $line_height}]
set outer_band [expr {2.0 * $free / 7.0}]
set port_band [expr {3.0 * $free / 7.0}]

if {$line_width + 2 * $margin > $core_ux - $core_lx} {
  error "glb_macros: a line of ${line_width} um does not fit the core width"
}
if {$outer_band < $min_band} {
  error "glb_macros: bands of ${outer_band} um are too narrow for the core height"
}

set origin_x [expr {$core_lx + (($core_ux - $core_lx) - $line_width) / 2.0}]
set line_y [list [expr {$core_ly + $margin}]]
lappend line_y [expr {[lindex $line_y 0] + $line_height + $outer_band}]
lappend line_y [expr {[lindex $line_y 1] + $line_height + $port_band}]
lappend line_y [expr {[lindex $line_y 2] + $line_height + $outer_band}]

# PLACEMENT
# A bank's macros form a column. Two banks face each other across a channel,
# the left one mirrored, because the macros have their pins on one edge. The
# line below each band is turned over, so that the read data pins, which lie
# at the foot of an upright macro, face the band.
set half [expr {$pairs / 2}]
foreach macro $macros {
  lassign $macro group bank row name
  set pair [expr {$bank / 2}]
  set column [expr {($group % 2) * $half + $pair % $half}]
  set inner [expr {$pair / $half}]
  if {$group / 2 == 0} {
    set line [expr {$inner ? 1 : 0}]
    set flipped [expr {!$inner}]
  } else {
    set line [expr {$inner ? 2 : 3}]
    set flipped $inner
  }

  set x [expr {$origin_x + $column * ($pair_width + $pair_gap)}]
  if {$bank % 2 == 0} {
    set orientation [expr {$flipped ? "R180" : "MY"}]
  } else {
    set orientation [expr {$flipped ? "MX" : "R0"}]
    set x [expr {$x + $width + $channel}]
  }
  set y [expr {[lindex $line_y $line] + $row * ($height + $gap)}]
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
}

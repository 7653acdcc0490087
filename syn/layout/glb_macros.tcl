# Macros of the global buffer, each bank group as one block in its own corner
# of the core, so that a group's request selects and read-return muxes sit
# beside its macros and the port side takes the cross between the groups.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap [expr {2 * max($halo_x, $halo_y)}]
set channel 30.0
set margin 10.0

# MACROS BY GROUP, BANK AND ROW
set macros {}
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
  set rows [expr {max($rows, $row + 1)}]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
}

# GROUP SHAPE
# Banks pair up across a channel, and the pairs form lines. The line length
# that gives the squarest block is taken.
set pairs 4
set bank_height [expr {$rows * $height + ($rows - 1) * $gap}]
set pair_width [expr {2 * $width + $channel}]
set best {}
foreach per_line {1 2 4} {
  set lines [expr {($pairs + $per_line - 1) / $per_line}]
  set block_width [expr {$per_line * $pair_width + ($per_line - 1) * $gap}]
  set block_height [expr {$lines * $bank_height + ($lines - 1) * $gap}]
  set skew [expr {abs($block_width - $block_height)}]
  if {$best eq "" || $skew < [lindex $best 0]} {
    set best [list $skew $per_line $block_width $block_height]
  }
}
lassign $best skew per_line block_width block_height

if {$block_width + $margin > ($core_ux - $core_lx) / 2.0 ||
    $block_height + $margin > ($core_uy - $core_ly) / 2.0} {
  error "glb_macros: a group of ${block_width} by ${block_height} um does not fit a quarter of the core"
}

# PLACEMENT
# A bank's macros form a column. Two banks face each other across a channel,
# the left one mirrored, because the macros have their pins on one edge.
foreach macro $macros {
  lassign $macro group bank row name
  if {$group % 2 == 0} {
    set origin_x [expr {$core_lx + $margin}]
  } else {
    set origin_x [expr {$core_ux - $margin - $block_width}]
  }
  if {$group / 2 == 0} {
    set origin_y [expr {$core_ly + $margin}]
  } else {
    set origin_y [expr {$core_uy - $margin - $block_height}]
  }

  set pair [expr {$bank / 2}]
  set line [expr {$pair / $per_line}]
  set column [expr {$pair % $per_line}]
  set x [expr {$origin_x + $column * ($pair_width + $gap)}]
  if {$bank % 2 == 0} {
    set orientation MY
  } else {
    set orientation R0
    set x [expr {$x + $width + $channel}]
  }
  set y [expr {$origin_y + $line * ($bank_height + $gap) + $row * ($height + $gap)}]

  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
}

# Keep M5 off the pin column of every register-file macro.

# The pins of the fakeregfile macros sit on the macro's left edge in its own
# frame, each between the ends of two M4 supply pins. Vias dropped onto them
# from M5 short to each other on the one M5 track above the column, so the
# column is blocked above M4 and every pin leaves on M4.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set outside [expr {round(0.3 * $dbu)}]
set inside [expr {round(0.1 * $dbu)}]
set blocked 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || ![string match fakeregfile* [$master getName]]} {
    continue
  }
  set box [$inst getBBox]
  if {[$inst getOrient] in {R0 MX}} {
    set left [expr {[$box xMin] - $outside}]
    set right [expr {[$box xMin] + $inside}]
  } else {
    set left [expr {[$box xMax] - $inside}]
    set right [expr {[$box xMax] + $outside}]
  }
  foreach layer {M5} {
    odb::dbObstruction_create $block [[ord::get_db_tech] findLayer $layer] \
      $left [$box yMin] $right [$box yMax]
  }
  incr blocked
}
puts "Blocked the pin column of $blocked register-file macros"

# SRAM macros in two rows along the lower and upper core edges with their pin
# edges facing the logic between them. The macros have every pin on one edge,
# and channels between stacked macros were too narrow for their tie cells and
# wires, so global routing overflowed over the macros.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set site_width [[lindex [$block getRows] 0] getSite]
set site_width [$site_width getWidth]
set row_height [[[lindex [$block getRows] 0] getSite] getHeight]
set min_gap [expr {round(20 * $dbu)}]
set halo [expr {round(10 * $dbu)}]

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]
set lower_count [expr {([llength $macros] + 1) / 2}]
set rows [list [lrange $macros 0 [expr {$lower_count - 1}]] [lrange $macros $lower_count end]]

foreach row $rows side {lower upper} {
  if { [llength $row] == 0 } {
    continue
  }
  set width 0
  foreach inst $row {
    incr width [[$inst getMaster] getWidth]
  }
  set gap [expr {([$core dx] - $width) / ([llength $row] + 1)}]
  if { $gap < $min_gap } {
    error "the $side row of macros is [expr {$width / $dbu}] um wide, too wide for the core"
  }

  set x [expr {[$core xMin] + $gap}]
  foreach inst $row {
    set master [$inst getMaster]
    set left [expr {[$core xMin] + (($x - [$core xMin]) / $site_width) * $site_width}]
    # Pins are on the lower edge of an unmirrored macro
    if { $side eq "lower" } {
      set orient MX
      set bottom [$core yMin]
    } else {
      set orient R0
      set bottom [expr {[$core yMax] - [$master getHeight]}]
      set bottom [expr {[$core yMin] + (($bottom - [$core yMin]) / $row_height) * $row_height}]
    }
    $inst setOrient $orient
    $inst setLocation $left $bottom
    $inst setPlacementStatus LOCKED

    set box [$inst getBBox]
    odb::dbBlockage_create $block [expr {[$box xMin] - $halo}] [expr {[$box yMin] - $halo}] \
      [expr {[$box xMax] + $halo}] [expr {[$box yMax] + $halo}]
    puts [format "macro %s %s at %.2f %.2f" [$inst getName] $orient \
      [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}]]
    set x [expr {$x + [$master getWidth] + $gap}]
  }
}

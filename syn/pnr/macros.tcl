# SRAM macros in rows with their pin edges facing the logic beside them. The
# macros have every pin on one edge, and channels between stacked macros were
# too narrow for their tie cells and wires, so global routing overflowed over
# the macros. Two rows run along the lower and upper core edges. With
# DVR_MACRO_ROWS=4 two more rows stand back to back across the middle of the
# core, so that a unit with many macros gets a core about half as wide and
# twice as tall, with a band of logic on each side of the middle pair.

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
set row_count [expr {[info exists ::env(DVR_MACRO_ROWS)] ? $::env(DVR_MACRO_ROWS) : 2}]
if { $row_count == 2 } {
  set sides {lower upper}
} elseif { $row_count == 4 } {
  set sides {lower middle_lower middle_upper upper}
} else {
  error "DVR_MACRO_ROWS is $row_count, where 2 or 4 rows are placed"
}
# Row r takes the macros from the ceiling of r n / rows on, the lower rows one more
set count [llength $macros]
set rows {}
for {set r 0} {$r < $row_count} {incr r} {
  set first [expr {($r * $count + $row_count - 1) / $row_count}]
  set next [expr {(($r + 1) * $count + $row_count - 1) / $row_count}]
  lappend rows [lrange $macros $first [expr {$next - 1}]]
}
set middle [expr {([$core yMin] + [$core yMax]) / 2}]

foreach row $rows side $sides {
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
    # Pins are on the lower edge of an unmirrored macro. The lower row and the
    # upper one of the middle pair face up, the others face down.
    switch $side {
      lower {
        set orient MX
        set bottom [$core yMin]
      }
      middle_lower {
        set orient R0
        set bottom [expr {$middle - $halo - [$master getHeight]}]
      }
      middle_upper {
        set orient MX
        set bottom [expr {$middle + $halo}]
      }
      upper {
        set orient R0
        set bottom [expr {[$core yMax] - [$master getHeight]}]
      }
    }
    set bottom [expr {[$core yMin] + (($bottom - [$core yMin]) / $row_height) * $row_height}]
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

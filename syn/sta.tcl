# Timing of a synthesized netlist at the slow and fast corners

foreach lef $::env(DVR_STA_LEFS) {
  read_lef $lef
}
define_corners slow fast
foreach lib $::env(DVR_STA_SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(DVR_STA_FAST_LIBS) {
  read_liberty -corner fast $lib
}
read_verilog $::env(DVR_STA_NETLIST)
link_design $::env(DVR_STA_TOP)
read_sdc $::env(DVR_STA_SDC)

# ABC leaves long buffer chains and flop outputs with fanouts in the
# thousands, so we rebuild the buffering as the floorplan step does and time
# the netlist without wires.
puts "cells, synthesized"
report_cell_usage
set_max_fanout 16 [current_design]
remove_buffers
puts "cells, without buffers"
report_cell_usage
repair_design -pre_placement
puts "cells, rebuffered"
report_cell_usage

# The SRAM macros' inputs need more hold time than a flop gives them, so hold
# is repaired here as the layout does after the clock tree. The clocks are
# still ideal, so no margin is added for skew.
repair_timing -hold -hold_margin 0
puts "cells, hold repaired"
report_cell_usage

foreach {check corner delay} {setup slow max setup fast max hold slow min hold fast min} {
  puts "$check, $corner corner"
  report_checks -scenes $corner -path_delay $delay -fields {fanout cap slew} -digits 3
}

# Worst setup endpoint at the slow corner and worst hold endpoint at the fast
# corner of each instance below the top, for hierarchical netlists
if { [info exists ::env(DVR_STA_UNITS)] && $::env(DVR_STA_UNITS) } {
  set tight_limit 3e-9
  set tight [dict create]
  foreach {check corner delay} {setup slow max hold fast min} {
    set worst [dict create]
    set paths [find_timing_paths -path_delay $delay -scenes $corner \
                 -group_path_count $::env(DVR_STA_UNITS) -endpoint_path_count 1]
    foreach path_end $paths {
      set pin [get_full_name [$path_end pin]]
      set unit [lindex [split $pin /] 0]
      if { $unit eq $pin } {
        set unit "(outputs)"
      }
      set slack [$path_end slack]
      set start [get_full_name [get_property $path_end startpoint]]
      if { ![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 0] } {
        dict set worst $unit [list $slack $start $pin]
      }
      if { $check eq "setup" && $slack < $tight_limit } {
        set key [list [regsub -all {\[\d+\]} $start {[*]}] [regsub -all {\[\d+\]} $pin {[*]}]]
        set count 1
        if { [dict exists $tight $key] } {
          lassign [dict get $tight $key] worst_slack count
          set slack [expr {min($slack, $worst_slack)}]
          incr count
        }
        dict set tight $key [list $slack $count]
      }
    }
    puts "$check per unit, $corner corner, [llength $paths] endpoints"
    dict for {unit found} $worst {
      lassign $found slack start end
      puts [format "%-40s %8.3f %s -> %s" $unit [expr {$slack * 1e9}] $start $end]
    }
  }

  # Setup endpoints under 3 ns at the slow corner, grouped by start and end
  # register with their bit indices dropped
  set rows {}
  dict for {key found} $tight {
    lappend rows [list {*}$found {*}$key]
  }
  puts "setup under 3 ns, slow corner, [llength $rows] register pairs"
  foreach row [lsort -real -index 0 $rows] {
    lassign $row slack count start end
    puts [format "%8.3f %6d  %s -> %s" [expr {$slack * 1e9}] $count $start $end]
  }
}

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
set_max_fanout 16 [current_design]
remove_buffers
repair_design -pre_placement

# The reset tree is built and timed with the clock tree after placement, so
# the reset port is left out here.
set reset_ports [get_ports -quiet rst_n]
if { [llength $reset_ports] > 0 } {
  set_false_path -from $reset_ports
}

puts "setup, slow corner"
report_checks -scenes slow -path_delay max -fields {fanout cap slew} -digits 3
puts "hold, fast corner"
report_checks -scenes fast -path_delay min -digits 3

# Worst setup endpoint of each unit below the top, for hierarchical netlists
if { [info exists ::env(DVR_STA_UNITS)] && $::env(DVR_STA_UNITS) } {
  set worst [dict create]
  foreach path_end [find_timing_paths -path_delay max -scenes slow \
                      -group_path_count $::env(DVR_STA_UNITS) -endpoint_path_count 1] {
    set pin [get_full_name [$path_end pin]]
    set unit [lindex [split $pin /] 0]
    if { $unit eq $pin } {
      set unit "(outputs)"
    }
    set slack [$path_end slack]
    if { ![dict exists $worst $unit] || $slack < [dict get $worst $unit] } {
      dict set worst $unit $slack
    }
  }
  puts "setup per unit, slow corner"
  dict for {unit slack} $worst {
    puts [format "%-32s %8.3f" $unit [expr {$slack * 1e9}]]
  }
}

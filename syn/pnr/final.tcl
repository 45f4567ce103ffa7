# Worst slack per corner and unrouted nets of the final design, for report.py

set summary [open $::env(REPORTS_DIR)/6_dvr_summary.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1]
    if { [llength $paths] == 0 } {
      error "no $check path at the $corner corner"
    }
    set worst [[lindex $paths 0] slack]
    foreach path_end $paths {
      set worst [expr {min($worst, [$path_end slack])}]
    }
    puts $summary [format "slack %s %s %.3f" $check $corner [expr {$worst * 1e9}]]
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $summary "unrouted nets $unrouted"
close $summary

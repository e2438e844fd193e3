# slack at each corner, which the flow's own report merges into one figure
set report [open [file join $::env(REPORTS_DIR) 6_layout.rpt] w]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -scenes $corner -path_delay $delay -sort_by_slack]
    if {[llength $paths] == 0} {
      error "no $check path at corner $corner"
    }
    set worst [get_property [lindex $paths 0] slack]
    set total 0.0
    set failing [find_timing_paths -scenes $corner -path_delay $delay -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1]
    foreach path $failing {
      set total [expr {$total + [get_property $path slack]}]
    }
    puts $report [format "%s %s worst %.1f total %.1f failing %d" $corner $check $worst $total \
      [llength $failing]]
  }
}

# cells without fill and tap cells, and signal nets with pins but no wire
set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ni {CORE_SPACER CORE_WELLTAP}} {
    incr cells
  }
}
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "cells $cells"
puts $report "unrouted $unrouted"
close $report

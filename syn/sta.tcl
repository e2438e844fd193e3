# static timing of a synthesized netlist at one corner
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# the reset tree is built during placement, so before placement only data pins are timed
set_false_path -from [get_ports i_rst_n]

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded -digits 1
report_checks -path_delay min -group_path_count 3 -digits 1
report_wns -digits 1
report_tns -digits 1
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1

proc worst_path {pin} {
  set worst {}
  foreach path [find_timing_paths -to $pin -path_delay max] {
    if {$worst eq {} || [get_property $path slack] < [get_property $worst slack]} {
      set worst $path
    }
  }
  return $worst
}

proc path_line {path} {
  set from [get_full_name [get_property $path startpoint]]
  set to [get_full_name [get_property $path endpoint]]
  return "slack [format %.1f [get_property $path slack]] from $from to $to"
}

# endpoints grouped by the instance of the top level that holds them
set blocks {}
foreach cell [get_cells -filter "is_hierarchical == 1" *] {
  dict set blocks [get_full_name $cell] {}
}
set design $::env(DESIGN_NAME)
set slacks {}
foreach pin [sta::endpoints] {
  set slack [get_property $pin slack_max]
  if {![string is double -strict $slack]} {
    error "endpoint [get_full_name $pin] has slack $slack"
  }
  if {$slack > 1e20} {
    continue
  }
  set name [get_full_name $pin]
  set first [lindex [split $name /] 0]
  set block [expr {[dict exists $blocks $first] ? $first : $design}]
  dict lappend slacks $block [list $slack $pin]
}

# worst setup path per block
set checked_worst 1e30
dict for {block entries} $slacks {
  set entries [lsort -real -index 0 $entries]
  set failing 0
  foreach entry $entries {
    if {[lindex $entry 0] < 0} {
      incr failing
    }
  }
  set path [worst_path [lindex $entries 0 1]]
  puts "block $block endpoints [llength $entries] failing $failing [path_line $path]"
  report_checks -to [lindex $entries 0 1] -path_delay max -format full -digits 1
  set checked_worst [expr {min($checked_worst, [lindex $entries 0 0])}]
}
set worst [sta::time_sta_ui [sta::worst_slack_cmd max]]
if {abs($worst - $checked_worst) > 0.05} {
  error "worst slack $worst is not found among the grouped endpoints ($checked_worst)"
}

# ten worst endpoints of the design
set everything [lsort -real -index 0 [concat {*}[dict values $slacks]]]
for {set rank 1} {$rank <= 10 && $rank <= [llength $everything]} {incr rank} {
  set pin [lindex $everything [expr {$rank - 1}] 1]
  puts "path $rank [path_line [worst_path $pin]]"
  report_checks -to $pin -path_delay max -format full -digits 1
}

# memory macros by type and by the ram wrapper instance that holds them
set macros {}
set rams {}
foreach cell [get_cells -hierarchical -filter "ref_name =~ fake*" *] {
  set macro [get_property $cell ref_name]
  set wrapper [join [lrange [split [get_full_name $cell] /] 0 end-1] /]
  dict incr macros $macro
  dict incr rams "$wrapper $macro"
}
dict for {macro count} $macros {
  puts "macro $macro $count"
}
dict for {ram count} $rams {
  puts "ram $ram $count"
}

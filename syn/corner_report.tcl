# Slack per corner and routed nets

set report_path $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_path w]
set path_limit 1000

# Sum the failing endpoints of one corner and check kind
proc corner_figures {scene kind limit} {
  set paths [find_timing_paths -path_delay $kind -scenes $scene \
    -group_path_count $limit -endpoint_path_count 1 -slack_max 0]
  set total 0.0
  set count 0
  foreach path $paths {
    set slack [get_property $path slack]
    if {$slack < 0} {
      set total [expr {$total + $slack}]
      incr count
    }
  }
  set worst [find_timing_paths -path_delay $kind -scenes $scene -sort_by_slack]
  if {[llength $worst] == 0} {
    return [list none 0 0.0]
  }
  return [list [get_property [lindex $worst 0] slack] $count $total]
}

puts $report "== corners"
foreach scene [sta::scenes] {
  set name [$scene name]
  foreach kind {max min} check {setup hold} {
    lassign [corner_figures $name $kind $path_limit] worst count total
    puts $report [format "corner %s %s worst %s failing %d total %.3f" \
      $name $check $worst $count $total]
  }
}

# Count signal nets that have pins to join but no wire
puts $report "== routed nets"
set signal_nets 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $report "signal nets $signal_nets unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $report "unrouted $name"
}

# Keep the worst paths of each corner for the record
puts $report "== worst paths"
close $report
foreach scene [sta::scenes] {
  set name [$scene name]
  foreach kind {max min} {
    report_checks -path_delay $kind -scenes $name -group_path_count 5 -format end >> $report_path
  }
  report_checks -path_delay max -scenes $name -format full_clock_expanded >> $report_path
  report_checks -path_delay min -scenes $name -format full_clock_expanded >> $report_path
}
puts "corner report: $report_path"

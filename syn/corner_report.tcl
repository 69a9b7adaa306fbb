# Slack per corner and clock, and routed nets

set report_path $::env(REPORTS_DIR)/6_corners.rpt
set paths_path $::env(REPORTS_DIR)/6_worst_paths.rpt
set path_limit 1000
set crossing_limit 100000

# Worst slack, failing endpoints and their sum for one corner and check
proc slack_figures {scene kind limit args} {
  set failing [find_timing_paths -path_delay $kind -scenes $scene {*}$args \
    -group_path_count $limit -endpoint_path_count 1 -slack_max 0]
  set total 0.0
  set count 0
  foreach path $failing {
    set slack [get_property $path slack]
    if {$slack < 0} {
      set total [expr {$total + $slack}]
      incr count
    }
  }
  set worst [find_timing_paths -path_delay $kind -scenes $scene {*}$args -sort_by_slack]
  if {[llength $worst] == 0} {
    return [list none 0 0.0]
  }
  return [list [get_property [lindex $worst 0] slack] $count $total]
}

set report [open $report_path w]

# Whole corners
puts $report "== corners"
foreach scene [sta::scenes] {
  set name [$scene name]
  foreach kind {max min} check {setup hold} {
    lassign [slack_figures $name $kind $path_limit] worst count total
    puts $report [format "corner %s %s worst %s failing %d total %.3f" \
      $name $check $worst $count $total]
  }
}

# Each clock at each corner, by the clock that captures
puts $report "== clocks"
foreach scene [sta::scenes] {
  set name [$scene name]
  foreach clock [all_clocks] {
    set clock_name [get_property $clock name]
    foreach kind {max min} check {setup hold} {
      lassign [slack_figures $name $kind $path_limit -to $clock] worst count total
      puts $report [format "clock %s %s %s worst %s failing %d total %.3f" \
        $name $clock_name $check $worst $count $total]
    }
  }
}

# Paths between clocks at each corner, one line per group of start and end
# pins that differ only in their bit indices. A path that no delay bound
# covers is timed as a synchronous path and counts as unbounded.
puts $report "== crossings"
foreach scene [sta::scenes] {
  set name [$scene name]
  foreach from_clock [all_clocks] {
    foreach to_clock [all_clocks] {
      if {$from_clock eq $to_clock} {
        continue
      }
      set from_name [get_property $from_clock name]
      set to_name [get_property $to_clock name]
      set groups {}
      foreach path [find_timing_paths -path_delay max -scenes $name -from $from_clock -to $to_clock \
        -group_path_count $crossing_limit -endpoint_path_count 1] {
        set start [get_full_name [get_property $path startpoint]]
        set end [get_full_name [get_property $path endpoint]]
        set group [regsub -all {\[[0-9]+\]} "$start $end" ""]
        set slack [get_property $path slack]
        set required [expr {[$path data_required_time] * 1e12}]
        if {![dict exists $groups $group]} {
          dict set groups $group [list 0 0 $required $slack]
        }
        lassign [dict get $groups $group] count bounded least worst
        incr count
        if {[$path is_path_delay]} {
          incr bounded
        }
        dict set groups $group [list $count $bounded [expr {min($least, $required)}] \
          [expr {min($worst, $slack)}]]
      }
      dict for {group figures} $groups {
        lassign $figures count bounded least worst
        puts $report [format "crossing %s %s %s %s endpoints %d bounded %d required %.1f worst %.3f" \
          $name $from_name $to_name $group $count $bounded $least $worst]
      }
    }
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
close $report

# Keep the worst paths of each corner in their own file
set paths [open $paths_path w]
close $paths
foreach scene [sta::scenes] {
  set name [$scene name]
  foreach kind {max min} {
    report_checks -path_delay $kind -scenes $name -group_path_count 5 -format end >> $paths_path
    report_checks -path_delay $kind -scenes $name -format full_clock_expanded >> $paths_path
  }
}
puts "corner report: $report_path"
puts "worst paths: $paths_path"

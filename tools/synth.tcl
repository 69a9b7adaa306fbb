# Synthesis on the ASAP7 slow corner
#
# Words: OUTPUT_DIR [PARAMETER=VALUE ...]. Run from the repository root.
# SYNTH_TOP, SYNTH_LIST (one or more file lists) and SYNTH_SDC select a unit
# instead of ool_top. SYNTH_THREADS sets the thread count and SYNTH_SEED the
# order in which gatesyn takes the gates (0 is its default).

set output_dir [lindex $argv 0]
set parameters [lrange $argv 1 end]
proc setting {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}
set top [setting SYNTH_TOP ool_top]
set file_list [setting SYNTH_LIST rtl/ool_top.f]
set sdc [setting SYNTH_SDC syn/ool_top.sdc]
set threads [setting SYNTH_THREADS 4]
set seed [setting SYNTH_SEED 0]
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# Expand a file list; paths count from the repository root
proc read_file_list {path} {
  set files {}
  set handle [open $path r]
  set words [regsub -all {//[^\n]*} [read $handle] ""]
  close $handle
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      set files [concat $files [read_file_list [lindex $words $index]]]
    } elseif {[string index $word 0] ni {"-" "+"}} {
      lappend files $word
    }
    incr index
  }
  return $files
}

# Slow-corner cells first, so they set the units; macros last
set cell_libs {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
set macro_libs {}
foreach macro {fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64} {
  lappend macro_libs $lib_dir/$macro.lib
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs
read_liberty {*}$macro_libs

set options [list -top $top -include rtl]
foreach parameter $parameters {
  lappend options -parameter $parameter
}
set sources {}
foreach list $file_list {
  lappend sources {*}[read_file_list $list]
}
read_rtl {*}$options {*}$sources

# Keep register polarity so the equivalence check can pair registers
set_design_rules -same_polarity

# Group the cells by module for the per-unit counts; logic is still
# optimised across the module borders, and the netlist is written flat
set_keep_hierarchy -all -across
link_design $top
read_sdc $sdc

set_thread_count $threads
puts "== synthesis with $threads threads, seed $seed"
synthesize -effort medium -seed $seed -stages $output_dir/stages

puts "== cells"
report_cell_usage
report_design_area

# Cells of each instance in the top, with everything below it
proc top_instances {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  set names {}
  foreach {match name} [regexp -all -inline -line {^\s*(?:\)|ool_\w+)\s+(u_\w+)\s*\(} $text] {
    lappend names $name
  }
  return $names
}

proc report_unit_cells {top} {
  set total [llength [get_cells -hierarchical *]]
  set counted 0
  foreach unit [top_instances rtl/$top.v] {
    set count [llength [get_cells -quiet -hierarchical $unit/*]]
    if {$count == 0} {
      # An instance inside a generate loop carries the loop's name in front
      set count [llength [get_cells -quiet -hierarchical *.$unit/*]]
    }
    incr counted $count
    puts [format "%-20s %8d" $unit $count]
  }
  puts [format "%-20s %8d" top [expr {$total - $counted}]]
  puts [format "%-20s %8d" total $total]
}

# A failed count must not cost the timing reports below
puts "== cells per unit"
if {[catch {report_unit_cells $top} message]} {
  puts "cells per unit: not counted: $message"
}
puts "== timing"
report_wns -max
report_tns -max
report_wns -min
report_checks -path_delay max -group_path_count 5
report_checks -path_delay min -group_path_count 2
puts "== endpoints with less than 100 ps of slack"
report_checks -path_delay max -group_path_count 2000 -slack_max 100 -format end
report_check_types -max_slew -max_capacitance -violators

write_netlist -flat $output_dir/$top.v
puts "netlist: $output_dir/$top.v"

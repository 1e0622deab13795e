# Post-synthesis timing at the slow corner

set top $::env(SYN_TOP)
set work $::env(SYN_WORK)
set results $work/results/asap7/$top/base
set reports $work/reports/asap7/$top/base

suppress_msg 1212

# Load the netlist
puts "timing: reading the slow-corner libraries"
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
puts "timing: linking $results/1_2_yosys.v"
read_verilog $results/1_2_yosys.v
link_design $top
read_sdc $results/1_synth.sdc

# Drop the synchronous reset from this report only. Before placement its net
# has no buffer tree, so every path from it shows the delay of one gate driving
# thousands of pins. Layout times it like any other input.
set reset_port [get_ports -quiet i_rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}

# Count cells
set cells [get_cells -hierarchical *]
set flops 0
set macros 0
set macro_types [dict create]
foreach cell $cells {
  set ref [get_property $cell ref_name]
  if {[string match DFF* $ref]} {
    incr flops
  } elseif {[string match fake* $ref]} {
    incr macros
    dict incr macro_types $ref
  }
}
puts "cells [llength $cells] (flops $flops, RAM macros $macros)"
foreach ref [lsort [dict keys $macro_types]] {
  puts "RAM macro $ref [dict get $macro_types $ref]"
}

# Count the difference units of pv_ime by the output bits kept in the netlist
set netlist [open $results/1_2_yosys.v r]
set diff_bits [dict create]
foreach {match index} [regexp -all -inline {shared_diff\s*\[([0-9]+)\]} [read $netlist]] {
  dict set diff_bits $index 1
}
close $netlist
if {[dict size $diff_bits] > 0} {
  puts "difference units [expr {[dict size $diff_bits] / 8}] ([dict size $diff_bits] output bits)"
}

set stat_file $reports/synth_stat.txt
if {[file exists $stat_file]} {
  set stat [open $stat_file r]
  foreach line [split [read $stat] "\n"] {
    if {[regexp {Chip area.*:\s*([0-9.]+)} $line -> area]} {
      puts "area [format %.0f $area] um2"
    }
  }
  close $stat
}

# Report slack
set worst [lindex [find_timing_paths -path_delay max -sort_by_slack] 0]
if {$worst eq ""} {
  puts "timing: no constrained path found"
  exit 1
}
puts [format "worst setup slack %.0f ps" [get_property $worst slack]]
report_tns -digits 0

source [file join [file dirname [info script]] paths.tcl]

report_groups 3 all
report_groups 3 register-to-register -from [all_registers -clock_pins] -to [all_registers -data_pins]

# Show the worst path in full
report_checks -path_delay max -fields {fanout cap slew} -digits 0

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
set cells [get_cells *]
set flops 0
set macros 0
foreach cell $cells {
  set ref [get_property $cell ref_name]
  if {[string match DFF* $ref]} {
    incr flops
  } elseif {[string match fake* $ref]} {
    incr macros
  }
}
puts "cells [llength $cells] (flops $flops, RAM macros $macros)"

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

# Strip bit indices and mapped cell suffixes so a bus counts once
proc register_group {pin} {
  set name [get_full_name $pin]
  regsub {/[A-Za-z0-9_]+$} $name {} name
  regsub {\$_.*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

# Count the cells between launch and capture
proc logic_depth {path_end} {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  set start [get_property $path_end startpoint]
  if {![get_property $start is_port]} {
    incr depth -1
  }
  return $depth
}

# List the worst distinct paths
proc report_groups {title args} {
  set path_limit 3
  puts "worst $path_limit $title paths by start and end group:"
  puts [format "  %8s  %5s  %-48s  %s" slack depth start end]
  set seen {}
  set path_ends [find_timing_paths -path_delay max -group_path_count 2000 -endpoint_path_count 1 \
    -sort_by_slack {*}$args]
  foreach path_end $path_ends {
    set start [register_group [get_property $path_end startpoint]]
    set end [register_group [get_property $path_end endpoint]]
    if {[lsearch -exact $seen "$start $end"] >= 0} {
      continue
    }
    lappend seen "$start $end"
    set slack [get_property $path_end slack]
    puts [format "  %8.0f  %5d  %-48s  %s" $slack [logic_depth $path_end] $start $end]
    if {[llength $seen] >= $path_limit} {
      break
    }
  }
}

report_groups all
report_groups register-to-register -from [all_registers -clock_pins] -to [all_registers -data_pins]

# Show the worst path in full
report_checks -path_delay max -fields {fanout cap slew} -digits 0

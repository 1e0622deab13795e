# Whole-block timing at the slow corner

set work $::env(SYN_WORK)
set units $::env(SYN_UNITS)

suppress_msg 1212

# Load the joined netlist
puts "block: reading the slow-corner libraries"
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
puts "block: linking $work/pv_top.v"
read_verilog $work/pv_top.v
link_design pv_top
read_sdc $::env(SYN_SDC)

# Drop the synchronous reset before placement, as in timing.tcl
set reset_port [get_ports -quiet i_rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}

# Check that every unit is present and count the leaf cells
set leaves 0
foreach cell [get_cells -hierarchical *] {
  if {[lsearch -exact $units [get_property $cell ref_name]] < 0} {
    incr leaves
  }
}
foreach unit $units {
  set found [get_cells -quiet -filter "ref_name == $unit" *]
  if {[llength $found] != 1} {
    puts "block: unit $unit is instantiated [llength $found] times at the top"
    exit 1
  }
}
puts "block leaf cells $leaves"
set glue 0
foreach cell [get_cells *] {
  if {[lsearch -exact $units [get_property $cell ref_name]] < 0} {
    incr glue
  }
}
puts "glue cells $glue"

# Report the whole block
set worst [lindex [find_timing_paths -path_delay max -sort_by_slack] 0]
if {$worst eq ""} {
  puts "block: no constrained path found"
  exit 1
}
puts [format "block worst setup slack %.0f ps" [get_property $worst slack]]
report_tns -digits 0

# Sum the failing endpoints of a path selection
proc failing_sum {args} {
  set total 0.0
  set count 0
  foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0 {*}$args] {
    set total [expr {$total + [get_property $path_end slack]}]
    incr count
  }
  return [list $total $count]
}

# Report the paths that cross a unit boundary from register to register
set unit_pins {}
foreach unit $units {
  set instance [get_cells -filter "ref_name == $unit" *]
  foreach pin [get_pins -of_objects $instance] {
    if {[get_property $pin direction] eq "input"} {
      lappend unit_pins $pin
    }
  }
}
set cross_args [list -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -through $unit_pins]
set cross [lindex [find_timing_paths -path_delay max -sort_by_slack {*}$cross_args] 0]
if {$cross eq ""} {
  puts "block: no path between units found"
  exit 1
}
puts [format "between units worst setup slack %.0f ps" [get_property $cross slack]]
lassign [failing_sum {*}$cross_args] cross_tns cross_count
puts [format "between units tns %.0f ps over %d endpoints" $cross_tns $cross_count]

source [file join [file dirname [info script]] paths.tcl]

report_groups 10 all
report_groups 5 between-unit {*}$cross_args

# Show the worst path between units in full
report_checks -path_delay max -fields {fanout cap slew} -digits 0 {*}$cross_args

# Sign-off checks of a routed unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Read the extracted parasitics of the final layout
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "pnr: $spef is missing"
  exit 1
}
read_spef $spef

# Count the cells and their area, leaving out fill, taps and end caps
set block [ord::get_db_block]
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[is_physical_only_master $master]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts [format "pnr cells %d macros %d area %.1f um2 core %.1f um2" $cells $macros $area $core_area]

# Count the signal nets left without wires
set unrouted 0
set nets 0
foreach net [$block getNets] {
  if {[lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "pnr: unrouted net [$net getName]"
  }
}
puts "pnr nets $nets unrouted $unrouted"

# List the data ports for the port delay check
foreach port [all_inputs -no_clocks] {
  puts "pnr port input [get_full_name $port]"
}
foreach port [all_outputs] {
  puts "pnr port output [get_full_name $port]"
}

# Report the worst slack and total negative slack of each corner
foreach corner $::env(CORNERS) {
  set scene [get_scenes $corner]
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $scene -sort_by_slack \
      -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
    set tns 0.0
    foreach path $paths {
      set tns [expr {$tns + [get_property $path slack]}]
    }
    set worst [lindex [find_timing_paths -path_delay $delay -scenes $scene -sort_by_slack] 0]
    if {$worst eq ""} {
      puts "pnr: no $check path at corner $corner"
      exit 1
    }
    puts [format "pnr %s %s worst slack %.1f ps total %.1f ps endpoints %d" \
      $corner $check [get_property $worst slack] $tns [llength $paths]]
  }
}

# Print the worst paths for reading
foreach corner $::env(CORNERS) {
  set scene [get_scenes $corner]
  puts "pnr: worst setup path at corner $corner"
  report_checks -path_delay max -scenes $scene -digits 1 -fields {fanout}
  puts "pnr: worst hold path at corner $corner"
  report_checks -path_delay min -scenes $scene -digits 1 -fields {fanout}
}

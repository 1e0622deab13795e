# Sign-off checks of a routed unit at both corners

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

# Count the signal nets left without wires
set unrouted 0
set nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "pnr nets $nets unrouted $unrouted"

# Report the worst slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack] 0]
    if {$path eq ""} {
      puts "pnr: no $check path at corner $corner"
      exit 1
    }
    puts [format "pnr %s %s worst slack %.1f ps" $corner $check [get_property $path slack]]
  }
  report_checks -path_delay max -scenes $corner -digits 1
  report_checks -path_delay min -scenes $corner -digits 1
}

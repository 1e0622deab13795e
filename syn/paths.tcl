# Path grouping for the timing summaries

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
proc report_groups {path_limit title args} {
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

# Worst setup path between each pair of units in a layout of several units

set block [ord::get_db_block]
set units {}
foreach inst [$block getInsts] {
  if {[regexp {^(u_[^./]+)[./]} [$inst getName] -> unit] && $unit ni $units} {
    lappend units $unit
  }
}
set units [lsort $units]

set between_file [open $::env(REPORTS_DIR)/signoff_WC_between.txt w]
puts $between_file [format "%-10s %-12s %-12s %s" slack from to path]
set worst_paths {}
foreach from $units {
  set from_cells [get_cells -quiet "$from.*"]
  foreach to $units {
    if {$from eq $to} {
      continue
    }
    set path [find_timing_paths -path_delay max -corner WC -group_path_count 1 \
      -from $from_cells -to [get_cells -quiet "$to.*"]]
    if {[llength $path] == 0} {
      continue
    }
    set path [lindex $path 0]
    puts $between_file [format "%-10.1f %-12s %-12s %s to %s" [get_property $path slack] \
      $from $to [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
    lappend worst_paths $path
  }
}
close $between_file

# Full reports of the same paths
set path_file $::env(REPORTS_DIR)/signoff_WC_between_paths.txt
file delete $path_file
foreach path $worst_paths {
  report_checks -path_delay max -corner WC -digits 1 \
    -from [get_property $path startpoint] -to [get_property $path endpoint] >> $path_file
}

# Sign-off figures of a routed unit, written after the final extraction

set signoff_file [open $::env(REPORTS_DIR)/signoff.rpt w]
set block [ord::get_db_block]
set dbu [$block getDefUnits]

# Slack per corner
puts $signoff_file "# slack"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set wns [worst_slack -$delay -corner $corner]
    set tns [total_negative_slack -$delay -corner $corner]
    puts $signoff_file [format "%s %s %.1f %.1f" $corner $check $wns $tns]
  }
}

# Cells, macros and area
# Fillers and decaps are left out, as in the flow's own area report. Taps
# count toward area but not toward cells.
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "CORE_SPACER"} {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {$type ne "CORE_WELLTAP"} {
    incr cells
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $signoff_file "# size"
puts $signoff_file [format "cells %d" $cells]
puts $signoff_file [format "macros %d" $macros]
puts $signoff_file [format "area %.1f" $area]
puts $signoff_file [format "core %.1f" $core_area]
puts $signoff_file [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]

# Routing
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff_file "# routing"
puts $signoff_file [format "unrouted %d" $unrouted]
puts $signoff_file [format "routed [expr {[design_is_routed] ? 1 : 0}]"]
close $signoff_file

# Worst paths of each check at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 5 \
      -fields {slew cap fanout} -digits 1 \
      > $::env(REPORTS_DIR)/signoff_${corner}_${check}.txt
  }
}

# Hold at the macros' inputs, where the macro asks for more than a flop's
# clock-to-output at the fast corner
set macro_cells [get_cells -quiet -filter "ref_name == fakeregfile_128x64" *]
if {[llength $macro_cells] > 0} {
  report_checks -path_delay min -corner BC -group_path_count 3 -digits 1 \
    -to [get_pins -of_objects $macro_cells -filter "direction == input"] \
    > $::env(REPORTS_DIR)/signoff_BC_macro_hold.txt
}

# Paths between the units of a whole block
if {[info exists ::env(PNR_BETWEEN_UNITS)] && $::env(PNR_BETWEEN_UNITS)} {
  source [file join [file dirname [info script]] between.tcl]
}

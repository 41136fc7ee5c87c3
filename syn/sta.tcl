# Timing of a synthesized netlist at the slow and fast corners

proc need {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "sta.tcl: $name is not set"
  }
  return $::env($name)
}

set top [need STA_TOP]
set netlist [need STA_NETLIST]
set sdc [need STA_SDC]
set out_dir [need STA_OUT]
set corner_libs [dict create slow [need STA_SLOW_LIBS] fast [need STA_FAST_LIBS]]
set place [expr {[info exists ::env(STA_PLACE)] && $::env(STA_PLACE) eq "1"}]
file mkdir $out_dir

# Libraries
if {$place} {
  foreach lef [need STA_LEFS] {
    read_lef $lef
  }
}
define_corners slow fast
dict for {corner libs} $corner_libs {
  foreach lib $libs {
    read_liberty -corner $corner $lib
  }
}

# Design
read_verilog $netlist
link_design $top
read_sdc $sdc

# Summary of worst and total negative slack per corner and check
proc summarize {channel heading} {
  puts $channel "# $heading"
  puts $channel [format "%-6s %-6s %10s %10s" corner check wns tns]
  foreach corner {slow fast} {
    foreach {check delay} {setup max hold min} {
      set wns [worst_slack -$delay -corner $corner]
      set tns [total_negative_slack -$delay -corner $corner]
      puts $channel [format "%-6s %-6s %10.1f %10.1f" $corner $check $wns $tns]
    }
  }
}

set summary [open $out_dir/summary.txt w]

# Quick placement. The synthesized netlist leaves high-fanout nets with weak
# drivers for layout to buffer, so without wires the timer is optimistic, and
# with wires but no buffering it is far too pessimistic. We place the cells,
# estimate wires from the placement, then repair slew and fanout and then
# setup, as layout does before the clock tree. Clocks stay ideal and hold is
# left to layout.
if {$place} {
  set platform [need STA_PLATFORM_DIR]
  source $platform/setRC.tcl
  set_dont_use [need STA_DONT_USE]
  initialize_floorplan -utilization 45 -aspect_ratio 1 -core_space 2 \
    -site asap7sc7p5t
  source $platform/openRoad/make_tracks.tcl
  place_pins -hor_layers M4 -ver_layers M5
  if {[llength [get_cells -quiet -hierarchical *u_macro*]] > 0} {
    rtl_macro_placer -halo_width 2 -halo_height 2
  }
  global_placement -density 0.6
  estimate_parasitics -placement
  repair_design
  estimate_parasitics -placement
  summarize $summary "placed, wires from placement, slew and fanout repaired"
  repair_timing -setup
  estimate_parasitics -placement
  summarize $summary "placed, setup repaired"
} else {
  summarize $summary "no wires, no repair"
}
close $summary

# Reports
foreach corner {slow fast} {
  foreach {check delay} {setup max hold min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 5 \
      -fields {slew cap fanout} -digits 1 > $out_dir/${corner}_${check}.txt
  }
}

# Timing of a synthesized netlist at the slow and fast corners, without wires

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
file mkdir $out_dir

# Libraries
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

# Reports
set summary [open $out_dir/summary.txt w]
puts $summary [format "%-6s %-6s %10s %10s" corner check wns tns]
foreach corner {slow fast} {
  foreach {check delay} {setup max hold min} {
    set wns [worst_slack -$delay -corner $corner]
    set tns [total_negative_slack -$delay -corner $corner]
    puts $summary [format "%-6s %-6s %10.1f %10.1f" $corner $check $wns $tns]
    report_checks -path_delay $delay -corner $corner -group_path_count 5 \
      -fields {slew cap fanout} -digits 1 > $out_dir/${corner}_${check}.txt
  }
}
close $summary

# gatesyn synthesis of one block; settings come from the environment (tools.mk)

proc need {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

proc optional {name fallback} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $fallback
}

# Read a file list in the simulator's format: +incdir+, -F, -f, -G, -D and
# sources, with paths taken from the list's own folder under -F.
proc read_flist {path base} {
  set fh [open $path r]
  set text [read $fh]
  close $fh
  regsub -all -line {(//|#).*$} $text {} text
  set words [regexp -all -inline {\S+} $text]
  set result [dict create files {} incdirs {} params {} defines {}]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {[string match +incdir+* $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne ""} {
          dict lappend result incdirs [file normalize [file join $base $dir]]
        }
      }
    } elseif {[string match +define+* $word]} {
      foreach def [split [string range $word 8 end] +] {
        if {$def ne ""} {
          dict lappend result defines $def
        }
      }
    } elseif {$word eq "-F" || $word eq "-f"} {
      incr i
      set child [lindex $words $i]
      if {$word eq "-F"} {
        set child [file normalize [file join $base $child]]
        set sub [read_flist $child [file dirname $child]]
      } else {
        set child [file normalize $child]
        set sub [read_flist $child [pwd]]
      }
      foreach key {files incdirs params defines} {
        dict set result $key [concat [dict get $result $key] [dict get $sub $key]]
      }
    } elseif {[string match -G* $word]} {
      set param [string range $word 2 end]
      if {$param eq ""} {
        incr i
        set param [lindex $words $i]
      }
      dict lappend result params $param
    } elseif {[string match -D* $word]} {
      dict lappend result defines [string range $word 2 end]
    } else {
      dict lappend result files [file normalize [file join $base $word]]
    }
  }
  return $result
}

set top [need SYN_TOP]
set flist [need SYN_FLIST]
set sdc [need SYN_SDC]
set out_dir [need SYN_OUT]
set libs [need SYN_LIBS]
set lefs [optional SYN_LEFS {}]
set dont_use [optional SYN_DONT_USE {}]
set blackboxes [optional SYN_BLACKBOXES {}]
set resets [optional SYN_RESET {}]
set extra_params [optional SYN_PARAMS {}]
set effort [optional SYN_EFFORT medium]
set paths [optional SYN_PATHS 10]
set stages [optional SYN_STAGES {}]
set same_polarity [optional SYN_SAME_POLARITY 0]

file mkdir $out_dir
set_thread_count [optional SYN_THREADS 1]

# Libraries and layout estimate
read_liberty $libs
if {$dont_use ne ""} {
  set_dont_use -quiet $dont_use
}
if {$lefs ne ""} {
  read_lef $lefs
}

# Design
set design [read_flist [file normalize $flist] [file dirname [file normalize $flist]]]
set rtl_options [list -top $top -ignore_assertions]
foreach dir [dict get $design incdirs] {
  lappend rtl_options -include $dir
}
foreach def [dict get $design defines] {
  lappend rtl_options -define $def
}
foreach param [concat [dict get $design params] $extra_params] {
  lappend rtl_options -parameter $param
}
foreach box $blackboxes {
  lappend rtl_options -blackbox $box
}
read_rtl {*}$rtl_options {*}[dict get $design files]
if {$resets ne ""} {
  set_reset_inputs $resets
}

# For equivalence, registers keep the polarity of the source and the inner
# stages are written as hints for the checker. Neither changes what the
# netlist computes.
if {$same_polarity} {
  set_design_rules -same_polarity
}

read_sdc $sdc
if {$stages ne ""} {
  synthesize -effort $effort -stages $stages
} else {
  synthesize -effort $effort
}

# Results
report_results > $out_dir/results.txt
report_design_area > $out_dir/area.txt
report_cell_usage > $out_dir/cells.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count $paths > $out_dir/paths.txt
report_checks -no_wires -path_count $paths > $out_dir/paths_no_wires.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.txt
write_netlist $out_dir/$top.v

# Lane block timing constraints, times in ps (the ASAP7 library unit)

set clk_period 2777
set in_max [expr {0.20 * $clk_period}]
set in_min [expr {0.02 * $clk_period}]
set out_max [expr {0.20 * $clk_period}]
set out_min 0
set crossing_max $clk_period

# Clocks
# The FIFO and the two-clock RAM wrapper, synthesized alone, name their
# clocks by side. A unit with one clock port gets that clock only.
set clock_ports {clk clk rd_clk clk phy_rx_clk phy_rx_clk wr_clk phy_rx_clk}
foreach {port_name clock_name} $clock_ports {
  set port [get_ports -quiet $port_name]
  if {[llength $port] > 0} {
    create_clock -name $clock_name -period $clk_period $port
    set_clock_uncertainty -setup 50 [get_clocks $clock_name]
  }
}
set two_clocks [expr {[llength [get_clocks -quiet phy_rx_clk]] > 0 &&
  [llength [get_clocks -quiet clk]] > 0}]

# Ports and their clocks
set clk_inputs {}
set phy_inputs {}
set async_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {$two_clocks && $name eq "phy_rx_rst_n"} {
    lappend async_inputs $port
  } elseif {$two_clocks && ([string match phy_rx_* $name] ||
      [string match wr_* $name])} {
    lappend phy_inputs $port
  } else {
    lappend clk_inputs $port
  }
}
set clk_outputs {}
set phy_outputs {}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {$two_clocks && ([string match wr_* $name] || $name eq "phy_rst_n")} {
    lappend phy_outputs $port
  } else {
    lappend clk_outputs $port
  }
}
set port_clock [lindex [all_clocks] 0]
if {[llength [get_clocks -quiet clk]] > 0} {
  set port_clock [get_clocks clk]
}

# Inputs
foreach {inputs clock} [list $clk_inputs $port_clock $phy_inputs phy_rx_clk] {
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -max $in_max $inputs
    set_input_delay -clock $clock -min $in_min $inputs
    set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
  }
}

# phy_rx_rst_n may move at any time and only a synchronizer in clk takes it,
# so it gets no input delay and no hold check, only the limit below
if {[llength $async_inputs] > 0} {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $async_inputs
}

# Outputs
foreach {outputs clock} [list $clk_outputs $port_clock $phy_outputs phy_rx_clk] {
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -max $out_max $outputs
    set_output_delay -clock $clock -min $out_min $outputs
  }
}

# Resets
# The reset trees get their buffers only in layout, so before that their
# recovery and removal paths would show the fanout of unbuffered nets. We
# time data pins only until then. The one clear pin that a reset reaches
# from the other clock is rst_n at the phy_rst_n synchronizer, which rst_n
# releases while the synchronizer's input is still low.
set clear_pins [all_registers -async_pins]
if {[llength $clear_pins] > 0} {
  set_false_path -to $clear_pins
}

# Crossings
# Each limit is one period of data path, with clock latency left out
set sync_inputs [get_cells -quiet -hierarchical *sync_meta_q*]
set held_to_phy [get_nets -quiet {reg_cfg_data[*] reg_rd_tag[*]}]
set held_to_clk [get_nets -quiet {rxs_rd_tag[*] rxs_rd_data[*]}]
set fifo_storage [get_cells -quiet -hierarchical *u_ram.g_flops.mem*]
puts "acf_lane.sdc: [llength [all_clocks]] clocks, [llength $sync_inputs]\
  synchronizer inputs, [llength $held_to_phy] + [llength $held_to_clk] held\
  bits, [llength $fifo_storage] FIFO storage flops, [llength $async_inputs]\
  asynchronous inputs"
if {$two_clocks && [llength $sync_inputs] == 0} {
  puts "acf_lane.sdc: warning: two clocks but no synchronizer"
}

if {$two_clocks} {
  set phy_clock [get_clocks phy_rx_clk]
  set clk_clock [get_clocks clk]

  # The clocks have no fixed phase or frequency relation. Their paths stay
  # timed (-allow_paths) only so that the limits below can bound each
  # crossing, because the timer drops a delay limit between clock groups.
  set_clock_groups -asynchronous -allow_paths -group clk -group phy_rx_clk

  # Edges of the two clocks meet at any phase, so hold is not checked
  set_false_path -hold -from $clk_clock -to $phy_clock
  set_false_path -hold -from $phy_clock -to $clk_clock

  # Each synchronizer input within one period, so that a gray pointer never
  # has two bits in flight when it is sampled. This covers the FIFO pointers
  # both ways, the configuration, read and cause toggles, their
  # acknowledges, the status levels, the reset request from phy_rx_rst_n,
  # and the receive half's reset into phy_rx_clk and back.
  if {[llength $sync_inputs] > 0} {
    set_max_delay -ignore_clock_latency $crossing_max -to $sync_inputs
  }

  # phy_rx_rst_n reaches its synchronizer within one period, which the
  # receive half's reset latency counts on
  if {[llength $async_inputs] > 0} {
    set_max_delay -ignore_clock_latency $crossing_max -from $async_inputs
  }

  # The configuration record and the read tag are held from their toggle
  # until it is acknowledged, and taken two synchronizer flops after it
  if {[llength $held_to_phy] > 0} {
    set_max_delay -ignore_clock_latency $crossing_max -through $held_to_phy -to $phy_clock
  }

  # The answer's tag and data are held until the next request, and taken
  # two synchronizer flops after their toggle
  if {[llength $held_to_clk] > 0} {
    set_max_delay -ignore_clock_latency $crossing_max -through $held_to_clk -to $clk_clock
  }

  # FIFO storage in flops (below the RAM wrapper's macro size). An entry is
  # written before the pointer that shows it enters the synchronizer, so
  # the read side never takes it while it changes.
  if {[llength $fifo_storage] > 0} {
    set_max_delay -ignore_clock_latency $crossing_max -from $fifo_storage -to $clk_clock
  }
}

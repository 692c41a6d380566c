set clk_period 1875
set word_period 2000
set design $::env(DESIGN_NAME)

# clock ports per domain
# A unit run puts its clock ports in the domain that the top gives them.
switch -- $design {
  lbn_d2d {
    set clock_ports {clk_core clk_core clk_tx clk_tx clk_rx clk_rx}
  }
  lbn_flit_fifo {
    set clock_ports {clk_core wr_clk clk_tx rd_clk}
  }
  lbn_sync_handshake {
    set clock_ports {clk_core src_clk clk_tx dst_clk}
  }
  lbn_ram_1r1w {
    set clock_ports {clk_core {wr_clk rd_clk}}
  }
  lbn_phy_tx {
    set clock_ports {clk_tx clk}
  }
  lbn_phy_rx -
  lbn_lane_align {
    set clock_ports {clk_rx clk}
  }
  default {
    set clock_ports {clk_core clk}
  }
}
array set period [list clk_core $clk_period clk_tx $word_period clk_rx $word_period]

# clocks
foreach {clock ports} $clock_ports {
  set found [get_ports -quiet $ports]
  if {[llength $found] > 0} {
    create_clock -name $clock -period $period($clock) $found
  }
}

# clock uncertainty in ps
# Source jitter, and before the clock tree an allowance for its skew.
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 15 [all_clocks]

# clock crossings
# The clocks have no phase relation. Every crossing goes through lbn_sync_bit,
# lbn_sync_handshake, lbn_rst_sync or the gray pointers and flit storage of
# lbn_flit_fifo. A crossing path is bounded by the shorter period of its two
# clocks from the launching flop's clock pin and has no hold check. The bound
# keeps the bits of a gray pointer within one period of the faster clock of
# each other, and the flit storage settled before the second read edge after
# its pointer, where the read side first uses it.
set domains {}
foreach clock {clk_core clk_tx clk_rx} {
  if {[llength [get_clocks -quiet $clock]] > 0} {
    lappend domains $clock
  }
}
foreach from $domains {
  foreach to $domains {
    if {$from ne $to} {
      set bound [expr {min($period($from), $period($to))}]
      set_max_delay -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to] $bound
      set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
    }
  }
}

# port delays in ps: input max, input min, output max, output min
# core in: host controllers and the APB master launch from flops and use 30% of the cycle
# core in min: a partner flop clock-to-q with no wire credited
# core out: the receiving block keeps 30% of its cycle for its own input logic
# core out min: receiver hold of about 20 ps with no wire credited
# tx in: word domain neighbours launch from flops and use 30% of the cycle
# tx out: PHY serializer setup plus the route to the PHY edge
# rx in: PHY clock-to-output on the forwarded clock plus the route from the PHY edge
# rx out: the receiving word domain block keeps 30% of its cycle
array set port_delay {
  clk_core {560 40 560 -20}
  clk_tx   {600 40 400 -20}
  clk_rx   {500 40 600 -20}
}

proc port_domain {name clock_ports} {
  set domains {}
  foreach {clock ports} $clock_ports {
    if {[llength [get_clocks -quiet $clock]] > 0} {
      lappend domains $clock
    }
  }
  if {[regexp {^phy_tx} $name] && [lsearch $domains clk_tx] >= 0} {
    return clk_tx
  }
  if {[regexp {^phy_rx} $name] && [lsearch $domains clk_rx] >= 0} {
    return clk_rx
  }
  if {[regexp {^(rd|dst)_} $name] && [llength $domains] > 1} {
    return [lindex $domains 1]
  }
  return [lindex $domains 0]
}

foreach port [all_inputs -no_clocks] {
  set clock [port_domain [get_full_name $port] $clock_ports]
  if {$clock ne ""} {
    lassign $port_delay($clock) in_max in_min
    set_input_delay -max $in_max -clock $clock $port
    set_input_delay -min $in_min -clock $clock $port
  }
}
foreach port [all_outputs] {
  set clock [port_domain [get_full_name $port] $clock_ports]
  if {$clock ne ""} {
    lassign $port_delay($clock) in_max in_min out_max out_min
    set_output_delay -max $out_max -clock $clock $port
    set_output_delay -min $out_min -clock $clock $port
  }
}

# port drive and load
# Every input is driven by a BUFx2 cell of the logic outside the block, and
# every output drives 4 fF, a few cell inputs and a short wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# reset synchronizer inputs
# These resets are asserted asynchronously and are released only through lbn_rst_sync.
foreach name {rst_core_n rst_tx_n rst_rx_n rst_n_in} {
  if {[llength [get_ports -quiet $name]] > 0} {
    set_false_path -from [get_ports $name]
  }
}

# ============================================================================
# constraint.sdc : 450 MHz single clock, port delays
# ============================================================================

set clk_period 2222
set clk_uncert 50
set io_block   [expr {$clk_period * 0.25}]
set io_link    [expr {($clk_period - $clk_uncert) / 2.0}]
set in_min     32
set out_min    20

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty $clk_uncert [get_clocks clk]

# Port delays count from the clock at one of the block's own flops. A unit
# port faces a flop of the neighbouring unit on the same clock tree, so after
# CTS the far side is modelled with this tree's insertion delay at each corner
# rather than at the ideal edge. Before CTS the reference arrival is zero.
set io_ref [lindex [all_registers -edge_triggered -clock_pins] 0]

# ============================================================================
# Port groups
# ============================================================================
# The block's own ports (host AXI, memory AXI, APB, interrupt) face the SoC.
# Every other port of a unit is one end of a link to another unit.
proc is_block_port {name} {
  foreach pattern {s_* m_* apb_* irq_o} {
    if {[string match $pattern $name]} { return 1 }
  }
  return 0
}
set block_in  {}
set block_out {}
set link_in   {}
set link_out  {}
foreach port [all_inputs -no_clocks] {
  set name [get_name $port]
  if {$name eq "rst_ni"} { continue }
  if {[is_block_port $name]} { lappend block_in $port } else { lappend link_in $port }
}
foreach port [all_outputs] {
  if {[is_block_port [get_name $port]]} { lappend block_out $port } else { lappend link_out $port }
}

# ============================================================================
# Maximum port delays
# ============================================================================
# A link splits the period less the uncertainty evenly between its driving
# and its receiving unit, so that unit runs that pass close every path between
# units. A path that passes through a unit from an input to an output has no
# budget left and shows up as a failure of that unit.

foreach {ports delay command} [list \
    $block_in  $io_block set_input_delay \
    $block_out $io_block set_output_delay \
    $link_in   $io_link  set_input_delay \
    $link_out  $io_link  set_output_delay] {
  if {[llength $ports] > 0} {
    $command -max $delay -clock clk -reference_pin $io_ref $ports
  }
}

# ============================================================================
# Minimum port delays
# ============================================================================
# Every unit input is driven, at the least, straight from a flop of the
# neighbouring unit, so its earliest change is that flop's clock-to-output.
# The fastest flop of the ASAP7 RVT library at the BC corner is DFFHQNx1,
# 32.2 ps (QN falling) at its smallest clock slew (5 ps) and load (0.72 fF),
# so 32 ps bounds every input from below. The receiving side carries the hold
# check of a path between units, because it assumes no logic in front of that
# flop. An output therefore needs only to change no earlier than a flop can,
# and a minimum of 20 ps against the 50 ps uncertainty asks for 30 ps.

set_input_delay  -min $in_min  -clock clk -reference_pin $io_ref [all_inputs -no_clocks]
set_output_delay -min $out_min -clock clk -reference_pin $io_ref [all_outputs]

# ============================================================================
# Reset
# ============================================================================
# At the top level rst_ni reaches only the reset synchronizer, whose first
# flop samples it asynchronously. A unit's rst_ni is the synchronizer's
# output, a flop on the same clock, so it is timed as a link: recovery and
# removal of every reset flop and the reset used as data are checked.

if {[llength [get_cells -quiet u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
} else {
  set_input_delay -max $io_link -clock clk -reference_pin $io_ref [get_ports rst_ni]
}

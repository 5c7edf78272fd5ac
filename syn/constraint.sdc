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
# Link splits
# ============================================================================
# A link splits the period less the uncertainty between its driving and its
# receiving unit, evenly unless a row below gives the receiving unit's share.
# The driving unit's output delay is that share and the receiving unit's input
# delay is the rest, so unit runs that pass close every path between units.
# Every port of a link must carry one share, so a port that fans out to
# several units gives all of them the same share.
set link_out_share [dict create]
set link_in_share  [dict create]
proc link {driver out_port receiver in_port share} {
  global link_out_share link_in_share
  foreach {table key} [list link_out_share "$driver $out_port" link_in_share "$receiver $in_port"] {
    if {[dict exists [set $table] $key] && [dict get [set $table] $key] != $share} {
      error "link split: $key has two shares"
    }
    dict set $table $key $share
  }
}

# Driving unit and output port, receiving unit and input port, share (ps)
# Background charges leave every source from a register, and svr_qos sums them
link svr_alloc  alloc_bg_charge_o             svr_qos  bg_charge_i              1300
link svr_alloc  alloc_bg_charge_valid_o       svr_qos  bg_charge_valid_i        1300
link svr_tier   tier_bg_charge_o              svr_qos  bg_charge_i              1300
link svr_tier   tier_bg_charge_valid_o        svr_qos  bg_charge_valid_i        1300
link svr_tier   tier_qos_ring_charge_o        svr_qos  bg_charge_i              1300
link svr_tier   tier_qos_ring_charge_valid_o  svr_qos  bg_charge_valid_i        1300
link svr_rpk    rpk_bg_charge_o               svr_qos  bg_charge_i              1300
link svr_rpk    rpk_bg_charge_valid_o         svr_qos  bg_charge_valid_i        1300

# Partition configuration comes straight from registers
link svr_csr    csr_part_o                    svr_qos  csr_qos_part_i           1300
link svr_csr    csr_part_o                    svr_hif  csr_hif_part_i           1300
link svr_csr    csr_part_o                    svr_mdc  csr_mdc_part_i           1300

# Free counts leave svr_alloc from registers, and svr_csr adds and compares them
link svr_alloc  alloc_csr_frame_avail_o       svr_csr  alloc_csr_frame_avail_i  1500
link svr_alloc  alloc_csr_chunk_avail_o       svr_csr  alloc_csr_chunk_avail_i  1500

# Background sums are the svr_qos output registers themselves
link svr_qos    qos_csr_bg_sum_o              svr_csr  qos_csr_bg_sum_i         1300

# ============================================================================
# Maximum port delays
# ============================================================================
# A path that passes through a unit from an input to an output fits only if
# the links at its two ends leave it time, and otherwise shows up as a
# failure of that unit.
set design [current_design]
set split_used {}
foreach {ports table command} [list \
    $link_in  $link_in_share  set_input_delay \
    $link_out $link_out_share set_output_delay] {
  foreach port $ports {
    set key "$design [regsub {\[[0-9]+\]$} [get_name $port] {}]"
    set delay $io_link
    if {[dict exists $table $key]} {
      set delay [dict get $table $key]
      if {$command eq "set_input_delay"} {
        set delay [expr {$clk_period - $clk_uncert - $delay}]
      }
      lappend split_used $key
    }
    $command -max $delay -clock clk -reference_pin $io_ref $port
  }
}

# A row that names a port this unit does not have is a typo
foreach key [concat [dict keys $link_in_share] [dict keys $link_out_share]] {
  if {[lindex $key 0] eq $design && [lsearch -exact $split_used $key] < 0} {
    error "link split: no port [lindex $key 1] on $design"
  }
}

# Block ports
foreach {ports command} [list $block_in set_input_delay $block_out set_output_delay] {
  if {[llength $ports] > 0} {
    $command -max $io_block -clock clk -reference_pin $io_ref $ports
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

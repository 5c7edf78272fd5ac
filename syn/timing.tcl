# ============================================================================
# timing.tcl : setup timing of the synthesized netlist at the WC corner
# ============================================================================
foreach lib $::env(LIB_FILES) { read_liberty $lib }
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(RESULTS_DIR)/1_synth.sdc
source $::env(PLATFORM_DIR)/setRC.tcl
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max -fields {fanout} -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1

# ============================================================================
# Worst setup slack per unit
# ============================================================================
# The reset synchronizer's output is unbuffered before clock tree synthesis
# and reaches every flop of the design, so its paths are listed on their own
# line and kept out of the per-unit table. The unit runs of make pnr time the
# buffered release against each unit's reset input.
set rst_flops [get_cells -quiet u_rst_sync*]
if {[llength $rst_flops] > 0} {
  foreach path [find_timing_paths -path_delay max -from $rst_flops] {
    puts [format "reset release worst slack (ps, unbuffered): %.1f" [get_property $path slack]]
  }
}
set unit_worst [dict create]
foreach path [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1] {
  set start [get_full_name [get_property $path startpoint]]
  if {[string match "u_rst_sync*" $start]} { continue }
  set endpoint [get_full_name [get_property $path endpoint]]
  # Units inside the host-path and tiering subsystems are named one level down
  set levels [split $endpoint "/."]
  set unit [lindex $levels 0]
  if {$unit in {u_host_path u_tiering}} { set unit [lindex $levels 1] }
  if {![string match "u_*" $unit]} { set unit "(top)" }
  set slack [get_property $path slack]
  if {![dict exists $unit_worst $unit] || $slack < [lindex [dict get $unit_worst $unit] 0]} {
    dict set unit_worst $unit [list $slack $start $endpoint]
  }
}
puts "unit worst setup slack (ps), reset synchronizer excluded"
foreach unit [lsort [dict keys $unit_worst]] {
  lassign [dict get $unit_worst $unit] slack start endpoint
  puts [format "unit %-10s %10.1f  %s -> %s" $unit $slack $start $endpoint]
}

# ============================================================================
# corners.tcl : routing and worst slack per corner after the final report
# ============================================================================
set summary $::env(REPORTS_DIR)/6_corners.rpt
set paths   $::env(REPORTS_DIR)/6_corners_paths.rpt
close [open $summary w]
close [open $paths w]

proc append_line { file text } {
  set channel [open $file a]
  puts $channel $text
  close $channel
}

# Routing state, 1 when every net has routed wires
append_line $summary "routed [design_is_routed -verbose]"

# Cells and their area, fillers and tap cells left out
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isFiller] || $type in {CORE_SPACER CORE_WELLTAP ENDCAP}} {
    continue
  }
  if {$type eq "BLOCK"} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
}
append_line $summary "cells $cells"
append_line $summary "macros $macros"
append_line $summary [format "area %.1f" $area]

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    append_line $summary "corner $corner $delay"
    report_checks -path_delay $delay -scenes $corner -format slack_only >> $summary
    append_line $paths "corner $corner $delay"
    report_checks -path_delay $delay -scenes $corner -fields {fanout} \
      -digits 1 >> $paths
  }
}

# Reset release: recovery (max) and removal (min) at the asynchronous reset
# pins, and how many such pins were timed
set reset_pins [all_registers -async_pins]
append_line $summary "reset pins [llength $reset_pins]"
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -to $reset_pins] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} { set worst $slack }
    }
    append_line $summary "reset $corner $delay $worst"
    append_line $paths "reset $corner $delay"
    report_checks -path_delay $delay -scenes $corner -to $reset_pins -fields {fanout} \
      -digits 1 >> $paths
  }
}

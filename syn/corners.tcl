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

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    append_line $summary "corner $corner $delay"
    report_checks -path_delay $delay -scenes $corner -format slack_only >> $summary
    append_line $paths "corner $corner $delay"
    report_checks -path_delay $delay -scenes $corner -fields {fanout} \
      -digits 1 >> $paths
  }
}

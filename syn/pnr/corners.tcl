# Slack of every corner after extraction, and the nets left without wires
set handle [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [sta::worst_slack -corner $corner -$delay]
    set total [sta::total_negative_slack -corner $corner -$delay]
    puts $handle [format "corner %s %s worst_slack %.2f tns %.2f" $corner $check $worst $total]
  }
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "unrouted_nets $unrouted"
close $handle

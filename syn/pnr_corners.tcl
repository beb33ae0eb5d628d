# -----------------------------------------------------------------------------
# pnr_corners.tcl : slack per corner and routed nets after finish
# -----------------------------------------------------------------------------

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# =============================================================================
# Slack per corner
# =============================================================================

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set wns [sta::worst_slack -corner $corner $min_max]
    set tns [sta::total_negative_slack -corner $corner $min_max]
    puts $report [format "corner %s %s wns %.4f tns %.4f" $corner $check $wns $tns]
  }
}

# =============================================================================
# Routed nets
# =============================================================================

# Power nets and nets with fewer than two pins carry no routing of their own.
set signal_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $report "nets routed $routed_nets of $signal_nets"

close $report

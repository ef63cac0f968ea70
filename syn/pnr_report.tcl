# Per-corner worst slack and unrouted signal nets of the final layout.
set report [open $::env(REPORTS_DIR)/6_gsk_signoff.rpt w]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set slack [sta::worst_slack -corner $corner -$check]
    puts $report [format "slack %s %s %.2f" $corner $check $slack]
  }
}

# UNROUTED NETS
# A signal net with two or more pins and no wire is open.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report

set report $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $report w]

# UNROUTED NETS
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if {[$net isSpecial] || $type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "unrouted nets $unrouted"

# RECOVERY AND REMOVAL
set async_pins [all_registers -async_pins]
puts $channel "async pins [llength $async_pins]"
close $channel

# SLACK BY CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $report a]
    puts $channel "corner $corner $check"
    close $channel
    report_checks -path_delay $delay -scenes $corner -digits 1 \
      -format full_clock_expanded >> $report
  }
}

# RESET CHECKS BY CORNER
# Reported apart, so that a reset check left cut shows as a missing section.
if {[llength $async_pins] > 0} {
  foreach corner $::env(CORNERS) {
    foreach {check delay} {recovery max removal min} {
      set channel [open $report a]
      puts $channel "corner $corner $check"
      close $channel
      report_checks -path_delay $delay -scenes $corner -digits 1 -to $async_pins \
        -format full_clock_expanded >> $report
    }
  }
}

# Layout sign-off figures

set summary_path $::env(REPORTS_DIR)/6_signoff.rpt
set summary [open $summary_path w]

# Time each corner on its own
# The flow's own figures take the worst over all corners, so setup and hold
# are listed here per corner from every endpoint, failing ones included.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    sta::with_output_to_variable worst {
      report_checks -path_delay $delay -corner $corner -format end \
        -group_path_count 1 -endpoint_path_count 1 -digits 2 -no_line_splits
    }
    sta::with_output_to_variable failing {
      report_checks -path_delay $delay -corner $corner -format end \
        -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0 -digits 2 \
        -no_line_splits
    }
    puts $summary "== corner $corner $check worst"
    puts $summary $worst
    puts $summary "== corner $corner $check failing"
    puts $summary $failing
  }
}

# Count the signal nets that have pins to join but no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "== unrouted nets"
puts $summary $unrouted

close $summary
puts "Sign-off figures written to $summary_path"

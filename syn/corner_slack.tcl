# Worst setup and hold slack of each corner after extraction

set corner_report $::env(REPORTS_DIR)/6_corner_slack.rpt
close [open $corner_report w]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $corner_report a]
    puts $channel "corner $corner $check"
    close $channel
    report_checks -path_delay $delay -corner $corner -format slack_only >> $corner_report
  }
}

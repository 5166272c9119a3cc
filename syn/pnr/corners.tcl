# worst slack of the routed design at each corner, with the parasitics of the final report
set report $::env(REPORTS_DIR)/6_corners.rpt
set file [open $report w]
close $file

foreach corner [sta::corners] {
  set name [$corner name]
  foreach check {max min} {
    set file [open $report a]
    puts $file "corner $name $check"
    close $file
    report_worst_slack -$check -corner $name -digits 2 >> $report
  }
}

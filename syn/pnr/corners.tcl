# worst slack of the routed design at each corner and whether every net is routed. A failing
# command leaves its line out, and report.py fails on the missing section.
set report $::env(REPORTS_DIR)/6_corners.rpt
set file [open $report w]
close $file

set names {}
if { [info exists ::env(CORNERS)] } {
  set names $::env(CORNERS)
} else {
  puts "corners.tcl: CORNERS is not set"
}

foreach name $names {
  foreach check {max min} {
    if { [catch {
      set paths [find_timing_paths -path_delay $check -corner $name -sort_by_slack]
      set slack [sta::format_time [[lindex $paths 0] slack] 2]
    } message] } {
      puts "corners.tcl: $message"
    } else {
      set file [open $report a]
      puts $file "corner $name $check worst slack $slack"
      close $file
    }
  }
}

if { [catch { set routed [design_is_routed] } message] } {
  puts "corners.tcl: $message"
} else {
  set file [open $report a]
  puts $file "routed $routed"
  close $file
}

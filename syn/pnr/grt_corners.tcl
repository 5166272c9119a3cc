# worst slack at each corner of a run that stopped after global routing, on global-routing parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_1_grt.odb 5_1_grt.sdc
estimate_parasitics -global_routing

foreach name $::env(CORNERS) {
  foreach check {max min} {
    set paths [find_timing_paths -path_delay $check -corner $name -sort_by_slack]
    puts "corner $name $check worst slack [sta::format_time [[lindex $paths 0] slack] 2]"
  }
}
report_cell_usage

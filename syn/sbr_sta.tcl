# time one module against the slow corner and the models of its children
set module $::env(SBR_MODULE)
set work $::env(SBR_WORK)
set children $::env(SBR_CHILDREN)

foreach lib [glob $::env(SBR_LIBDIR)/*.lib] {
  read_liberty $lib
}
foreach child $children {
  read_liberty $work/$child.lib
}
read_verilog $work/$module.v
link_design $module
read_sdc $::env(SBR_SDC)

# the reset tree is unbuffered until placement, so recovery and removal are left to the layout
set sta_recovery_removal_checks_enabled 0

set own 0
set models 0
foreach cell [get_cells *] {
  if {[lsearch -exact $children [get_property $cell ref_name]] >= 0} {
    incr models
  } else {
    incr own
  }
}

report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout net} -digits 1 > $work/$module.setup.rpt
report_checks -path_delay min -group_path_count 3 -digits 1 > $work/$module.hold.rpt
report_check_types -max_slew -max_capacitance -violators > $work/$module.drv.rpt

set fh [open $work/$module.paths w]
foreach path [find_timing_paths -path_delay max -group_path_count 20 -endpoint_path_count 1] {
  puts $fh [format "%.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
close $fh

proc worst {min_max args} {
  set path [find_timing_paths -path_delay $min_max -group_path_count 1 {*}$args]
  if {[llength $path] == 0} {
    return -
  }
  return [format %.1f [get_property [lindex $path 0] slack]]
}
set setup [worst max]
set hold [worst min]
if {[llength [all_registers]] > 0} {
  set internal [worst max -from [all_registers -clock_pins] -to [all_registers -data_pins]]
} else {
  set internal -
}

write_timing_model -library_name $module -cell_name $module $work/$module.lib
set fh [open $work/$module.result w]
puts $fh [format "%s %d %d %s %s %s" $module $own $models $setup $hold $internal]
close $fh

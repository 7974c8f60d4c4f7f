# Timing of one synthesized unit before placement, run by openroad inside the flow's environment

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

set report_dir $::env(HFS_STA_DIR)
set unit $::env(DESIGN_NAME)

# The reset nets carry no buffers until placement, so their recovery and
# removal checks are left to the layout and only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

proc pin_name {pin} {
  if {$pin eq "NULL" || $pin eq ""} {
    return "-"
  }
  return [get_full_name $pin]
}

proc worst_path {delay scene} {
  set paths [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1 \
    -sort_by_slack]
  if {[llength $paths] == 0} {
    return {}
  }
  return [lindex $paths 0]
}

proc count_violations {delay scene} {
  set paths [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max -0.0001]
  return [llength $paths]
}

# Checks on the constraints
check_setup -verbose > $report_dir/check_setup.rpt

# Setup at the slow corner, hold at the fast corner
report_checks -path_delay max -scenes WC -group_path_count 20 -sort_by_slack \
  -fields {fanout capacitance slew} -digits 1 > $report_dir/setup.rpt
report_checks -path_delay min -scenes BC -group_path_count 10 -sort_by_slack \
  -fields {fanout capacitance slew} -digits 1 > $report_dir/hold.rpt
report_checks -path_delay max -scenes WC -group_path_count 1000 -endpoint_path_count 1 \
  -slack_max 0 -format end > $report_dir/setup_violations.rpt

# Every endpoint of a clock domain crossing, to be checked against the synchronizers
set crossings 0
if {[llength [get_clocks -quiet clk_adc]] > 0} {
  set cdc_report [open $report_dir/cdc.rpt w]
  foreach {from to} {clk_adc clk_core clk_core clk_adc} {
    set paths [find_timing_paths -path_delay max -scenes WC -from [get_clocks $from] \
      -to [get_clocks $to] -group_path_count 100000 -endpoint_path_count 1]
    foreach path $paths {
      puts $cdc_report "$from -> $to [pin_name [get_property $path endpoint]]\
        [format %.1f [get_property $path slack]]"
      incr crossings
    }
  }
  close $cdc_report
}

# Results for the summary
set results [open $report_dir/timing.txt w]
puts $results "unit $unit"

foreach {check delay scene} {setup max WC hold min BC} {
  set path [worst_path $delay $scene]
  if {$path eq {}} {
    puts $results "${check}_slack none"
    continue
  }
  puts $results "${check}_slack [format %.1f [get_property $path slack]]"
  puts $results "${check}_start [pin_name [get_property $path startpoint]]"
  puts $results "${check}_end [pin_name [get_property $path endpoint]]"
  puts $results "${check}_violations [count_violations $delay $scene]"
}

# Macros by type
set macros {}
foreach cell [get_cells -quiet *] {
  set type [get_property [get_property $cell liberty_cell] name]
  if {[string match fake* $type]} {
    dict incr macros $type
  }
}
set macro_list {}
dict for {type count} $macros {
  lappend macro_list "${count}x$type"
}
puts $results "crossings $crossings"
puts $results "macros [expr {[llength $macro_list] > 0 ? [join $macro_list ,] : {none}}]"
puts $results "complete yes"
close $results

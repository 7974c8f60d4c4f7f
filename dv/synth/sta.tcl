# Timing of a synthesized unit, or of hfs_top over its units' netlists, before placement

source $::env(SCRIPTS_DIR)/load.tcl

set report_dir $::env(HFS_STA_DIR)
set unit $::env(DESIGN_NAME)

# Design
#
# For hfs_top the netlist holds only the top's own logic and one instance per
# unit, and each unit's own netlist supplies the module behind it.
if {[env_var_exists_and_non_empty HFS_UNIT_NETLISTS]} {
  source_env_var_if_exists PLATFORM_TCL
  source $::env(SCRIPTS_DIR)/read_liberty.tcl
  read_lef $::env(TECH_LEF)
  read_lef $::env(SC_LEF)
  foreach lef $::env(ADDITIONAL_LEFS) {
    read_lef $lef
  }
  foreach netlist $::env(HFS_UNIT_NETLISTS) {
    if {![file exists $netlist]} {
      error "unit netlist $netlist is missing"
    }
    read_verilog $netlist
  }
  read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
  link_design $unit
  read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc
} else {
  load_design 1_2_yosys.v 1_2_yosys.sdc
}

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

# Setup and hold at both corners
foreach scene {WC BC} {
  set corner [string tolower $scene]
  report_checks -path_delay max -scenes $scene -group_path_count 20 -sort_by_slack \
    -fields {fanout capacitance slew} -digits 1 > $report_dir/setup_$corner.rpt
  report_checks -path_delay min -scenes $scene -group_path_count 10 -sort_by_slack \
    -fields {fanout capacitance slew} -digits 1 > $report_dir/hold_$corner.rpt
  report_checks -path_delay max -scenes $scene -group_path_count 1000 -endpoint_path_count 1 \
    -slack_max 0 -format end > $report_dir/setup_violations_$corner.rpt
  report_checks -path_delay min -scenes $scene -group_path_count 1000 -endpoint_path_count 1 \
    -slack_max 0 -format end > $report_dir/hold_violations_$corner.rpt
}

# Hold at macro pins, which a port or a flop can drive with no logic between
set macro_pins {}
set macro_cells [get_cells -hierarchical -quiet -filter "ref_name =~ fake*" *]
if {[llength $macro_cells] > 0} {
  set macro_pins [get_pins -quiet -of_objects $macro_cells -filter "direction == input"]
}
foreach scene {WC BC} {
  set corner [string tolower $scene]
  if {[llength $macro_pins] > 0} {
    report_checks -path_delay min -scenes $scene -to $macro_pins -group_path_count 10 \
      -endpoint_path_count 1 -sort_by_slack -fields {fanout capacitance slew} -digits 1 \
      > $report_dir/hold_macro_$corner.rpt
  } else {
    set handle [open $report_dir/hold_macro_$corner.rpt w]
    puts $handle "No macro input pins."
    close $handle
  }
}

# Clock domain crossings
#
# Every crossing must end in an hfs_sync chain (only its first stage can be
# reached from the other clock, and the flattened names of a wide chain give no
# stage), go from the
# held word of an hfs_hs_sync to its destination register, or start in the
# array of an asynchronous FIFO, which the gray pointers guard. Any other
# crossing is counted as unexpected and fails the run.
proc crossing_kind {start end} {
  if {[string match {*.chain\[*} $end]} {
    return sync
  }
  if {[string match {*_sync.hold*} $start] && [string match {*_sync.dst_data*} $end]} {
    return handshake
  }
  if {[string match {*u_fifo.mem*} $start]} {
    return fifo
  }
  return unexpected
}

set crossings 0
set unexpected 0
if {[llength [get_clocks -quiet clk_adc]] > 0} {
  set cdc_report [open $report_dir/cdc.rpt w]
  foreach {from to} {clk_adc clk_core clk_core clk_adc} {
    set paths [find_timing_paths -path_delay max -scenes WC -from [get_clocks $from] \
      -to [get_clocks $to] -group_path_count 100000 -endpoint_path_count 1]
    foreach path $paths {
      set start [pin_name [get_property $path startpoint]]
      set end [pin_name [get_property $path endpoint]]
      set kind [crossing_kind $start $end]
      puts $cdc_report "$from -> $to $kind $start $end\
        [format %.1f [get_property $path slack]]"
      incr crossings
      if {$kind eq "unexpected"} {
        incr unexpected
      }
    }
  }
  close $cdc_report
}

# Results for the summary
set results [open $report_dir/timing.txt w]
puts $results "unit $unit"

foreach {check delay scene} {setup max WC hold min BC setup_bc max BC hold_wc min WC} {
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

# Worst slack per capturing clock, where the unit has both
if {[llength [get_clocks -quiet clk_adc]] > 0} {
  foreach clock {clk_core clk_adc} {
    foreach {check delay scene} {setup max WC hold min BC setup_bc max BC hold_wc min WC} {
      set paths [find_timing_paths -path_delay $delay -scenes $scene \
        -to [get_clocks $clock] -group_path_count 1 -sort_by_slack]
      if {[llength $paths] == 0} {
        puts $results "${clock}_${check}_slack none"
        continue
      }
      set path [lindex $paths 0]
      puts $results "${clock}_${check}_slack [format %.1f [get_property $path slack]]"
      puts $results "${clock}_${check}_start [pin_name [get_property $path startpoint]]"
      puts $results "${clock}_${check}_end [pin_name [get_property $path endpoint]]"
    }
  }
}

# Cells, area and macros by type
set cell_count 0
set cell_area 0.0
set macros {}
foreach cell [get_cells -hierarchical -quiet *] {
  set library_cell [get_property $cell liberty_cell]
  if {$library_cell eq "" || $library_cell eq "NULL"} {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + [get_property $library_cell area]}]
  set type [get_property $library_cell name]
  if {[string match fake* $type]} {
    dict incr macros $type
  }
}
set macro_list {}
dict for {type count} $macros {
  lappend macro_list "${count}x$type"
}
puts $results "cells $cell_count"
puts $results "area [format %.1f $cell_area]"
puts $results "crossings $crossings"
puts $results "crossings_unexpected $unexpected"
puts $results "macros [expr {[llength $macro_list] > 0 ? [join $macro_list ,] : {none}}]"
puts $results "complete yes"
close $results

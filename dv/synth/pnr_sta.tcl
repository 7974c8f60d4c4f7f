# Timing and power of a routed unit at both corners, run by openroad inside the flow's environment

source $::env(SCRIPTS_DIR)/load.tcl
set report_dir $::env(HFS_PNR_DIR)
set stage final
if {[info exists ::env(HFS_PNR_STAGE)]} {
  set stage $::env(HFS_PNR_STAGE)
}

if {$stage eq "grt"} {
  # A unit whose detailed routing did not end is timed on its global routes.
  # The flow keeps only the guides of those, which give no parasitics, so we
  # route the saved design again with the flow's own settings.
  load_design 5_1_grt.odb 5_1_grt.sdc
  pin_access
  global_route -congestion_report_file $report_dir/congestion.rpt {*}$::env(GLOBAL_ROUTE_ARGS)
  set_propagated_clock [all_clocks]
  estimate_parasitics -global_routing
} else {
  # make pnr-sta-<unit> passes a copy of the current constraint file instead
  # of the one the flow wrote, so that a routed unit can be timed again after
  # a constraint change.
  set constraints 6_final.sdc
  if {[info exists ::env(HFS_PNR_SDC)]} {
    set constraints $::env(HFS_PNR_SDC)
  }
  load_design 6_final.odb $constraints
  set spef $::env(RESULTS_DIR)/6_final.spef
  if {![file exists $spef]} {
    error "no extracted parasitics in $spef"
  }
  read_spef $spef
  set_propagated_clock [all_clocks]
}

proc pin_name {pin} {
  if {$pin eq "NULL" || $pin eq ""} {
    return "-"
  }
  return [get_full_name $pin]
}

check_setup -verbose > $report_dir/check_setup.rpt

# Recovery and removal of the now buffered resets are timed with the data pins.
# The slack is read back from the reports, because find_timing_paths crashes
# openroad on a routed design with parasitics.
set results [open $report_dir/pnr_timing.txt w]
puts $results "unit $::env(DESIGN_NAME)"
puts $results "stage $stage"
foreach scene {WC BC} {
  set corner [string tolower $scene]
  foreach {check delay} {setup max hold min} {
    report_checks -path_delay $delay -scenes $scene -group_path_count 10 -sort_by_slack \
      -fields {fanout capacitance slew} -digits 1 > $report_dir/${check}_$corner.rpt
    report_checks -path_delay $delay -scenes $scene -group_path_count 100000 \
      -endpoint_path_count 1 -slack_max 0 -format end > $report_dir/${check}_violations_$corner.rpt
  }
  report_power -scene $scene > $report_dir/power_$corner.rpt
  report_clock_latency -scenes $scene > $report_dir/clock_latency_$corner.rpt
}

# Hold at macro pins
#
# Before placement the tightest hold paths end on a macro pin, driven straight
# from a port or a flop, so we report them apart from the general hold list,
# one path for every macro input pin that has one.
set macro_cells [get_cells -quiet -filter "ref_name =~ fake*" *]
set macro_pins {}
if {[llength $macro_cells] > 0} {
  set macro_pins [get_pins -quiet -of_objects $macro_cells -filter "direction == input"]
}
puts $results "macro_input_pins [llength $macro_pins]"
foreach scene {WC BC} {
  set corner [string tolower $scene]
  if {[llength $macro_pins] > 0} {
    report_checks -path_delay min -scenes $scene -to $macro_pins -group_path_count 100000 \
      -endpoint_path_count 1 -sort_by_slack -fields {fanout capacitance slew} -digits 1 \
      > $report_dir/hold_macro_$corner.rpt
  } else {
    set handle [open $report_dir/hold_macro_$corner.rpt w]
    puts $handle "No macro input pins."
    close $handle
  }
}

# Signal nets with more than one pin and no routed wire, after detailed routing
if {$stage ne "grt"} {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins > 1 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $results "unrouted_nets $unrouted"
}
puts $results "complete yes"
close $results

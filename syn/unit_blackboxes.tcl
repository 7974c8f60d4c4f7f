# Units of hfs_top kept as black boxes, so that only the top's own logic is synthesized

# read_slang cannot black-box a module with type parameters, so we elaborate
# the whole block and empty each unit afterwards. Every instance gets its own
# module (hfs_fe$hfs_top.g_fe[0].u_fe), and all instances of a unit are moved
# to one box named after the unit, which its own netlist defines at timing.
foreach unit $::env(HFS_BLACKBOX_UNITS) {
  set modules {}
  foreach name [split [string trim [tee -q -s result.string select -list "${unit}\$hfs_top.*"]] "\n"] {
    if {$name ne {} && [string first / $name] < 0} {
      lappend modules $name
    }
  }
  if {[llength $modules] == 0} {
    error "unit $unit has no instance in hfs_top"
  }

  blackbox "${unit}\$hfs_top.*"
  yosys rename [lindex [lsort $modules] 0] $unit
  chtype -set $unit "hfs_top/t:${unit}\$hfs_top.*"
}

hierarchy -check -top hfs_top

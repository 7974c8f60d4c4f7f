# Elaboration check of one build: yosys -c syn/elab.tcl -- <build> <filelist>
if {$argc != 2} {
  puts stderr "usage: yosys -c syn/elab.tcl -- <build> <filelist>"
  exit 2
}
set build [lindex $argv 0]
set filelist [lindex $argv 1]
puts "elaborating the $build build from $filelist"

yosys read_slang -D SYNTHESIS -f $filelist --top hfs_top
yosys hierarchy -check -top hfs_top
yosys proc

# The clock gate holds the one intended latch. read_slang flattens the design,
# so its latch is told apart by the source file it comes from.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr %u %u %u a:src=*/hfs_clkgate.sv:* %d

# read_slang drives a variable that nothing assigns from an all-x buffer, which
# check does not see, so we look for those buffers in the netlist text.
set scratch [expr {[info exists ::env(TMPDIR)] ? $::env(TMPDIR) : "/tmp"}]
set netlist [file join $scratch "hfs_elab_[pid]_$build.il"]
yosys write_rtlil $netlist
set handle [open $netlist r]
set undriven {}
set in_buffer 0
set x_input 0
while {[gets $handle line] >= 0} {
  set line [string trim $line]
  if {[string match {cell $buf *} $line]} {
    set in_buffer 1
    set x_input 0
  } elseif {$in_buffer && [regexp {^connect \\A [0-9]+'[01]*x} $line]} {
    set x_input 1
  } elseif {$in_buffer && [regexp {^connect \\Y (.*)$} $line -> target]} {
    if {$x_input} {
      lappend undriven $target
    }
  } elseif {$line eq "end"} {
    set in_buffer 0
  }
}
close $handle
file delete $netlist
if {[llength $undriven] > 0} {
  yosys log "undriven: [join $undriven {, }]"
  error "[llength $undriven] undriven signals"
}

# Loops, undriven and multiply driven nets
yosys flatten
yosys opt_clean
yosys check -assert

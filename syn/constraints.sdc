# Clocks and port delays for any unit of hornfels-demod (ASAP7, times in ps)

set core_period 2604
set adc_period 32890

# The flops of a neighboring unit are leaves of the same core clock tree as
# ours, so its clock reaches them when ours reaches our own flops. Every core
# port is therefore timed from the clock arrival at one of our core flops (the
# reference pin below), which is the edge itself before the tree is built and
# the propagated insertion delay of that corner afterwards. Both ends of a port
# path then move with the tree, and the core clock carries no latency. Note
# that OpenSTA leaves the ideal latency of a clock out of an input delay taken
# from a reference pin, and that a source latency would count against the
# crossing bound below, which ignores only network latency.

# Port budgets as fractions of the port's own clock period
set input_max 0.30
set input_min 0.02
set output_max 0.30
set output_min 0.00

# Clocks
#
# A unit with only the core clock calls it clk. hfs_fe names its ADC clock clk
# and its core clock core_clk, and hfs_top has clk_core and clk_adc.
set adc_clock {}
set adc_ports {}

if {[llength [get_ports -quiet clk_core]] > 0} {
  create_clock -name clk_core -period $core_period [get_ports clk_core]
  create_clock -name clk_adc -period $adc_period [get_ports clk_adc]
  set core_clock clk_core
  set adc_clock clk_adc
  set adc_ports [get_ports {rst_adc_n adc_i* adc_q* agc_gain*}]
} elseif {[llength [get_ports -quiet core_clk]] > 0} {
  create_clock -name clk_core -period $core_period [get_ports core_clk]
  create_clock -name clk_adc -period $adc_period [get_ports clk]
  set core_clock clk_core
  set adc_clock clk_adc
  set adc_ports [get_ports {rst_n adc* agc_gain*}]
} else {
  create_clock -name clk -period $core_period [get_ports clk]
  set core_clock clk
}

# Port delays
#
# The neighboring unit is given 30% of the cycle on either side of a port, so
# a path from an input straight to an output has 40% left. A core port takes
# its delays from the reference pin, an ADC port from its clock.
proc set_port_delays {clock period ports reference} {
  global input_max input_min output_max output_min
  set inputs {}
  set outputs {}
  foreach port $ports {
    set direction [get_property $port direction]
    if {$direction eq "input"} {
      lappend inputs $port
    } elseif {$direction eq "output"} {
      lappend outputs $port
    }
  }
  set origin [list -clock [get_clocks $clock]]
  if {$reference ne {}} {
    lappend origin -reference_pin $reference
  }
  if {[llength $inputs] > 0} {
    set_input_delay -max [expr {$input_max * $period}] {*}$origin $inputs
    set_input_delay -min [expr {$input_min * $period}] {*}$origin $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {$output_max * $period}] {*}$origin $outputs
    set_output_delay -min [expr {$output_min * $period}] {*}$origin $outputs
  }
}

set clock_ports [get_ports -quiet {clk clk_core clk_adc core_clk}]
set core_ports {}
foreach port [all_inputs] {
  if {[lsearch -exact $clock_ports $port] < 0 && [lsearch -exact $adc_ports $port] < 0} {
    lappend core_ports $port
  }
}
foreach port [all_outputs] {
  if {[lsearch -exact $adc_ports $port] < 0} {
    lappend core_ports $port
  }
}

# Reference pin
#
# Any core flop will do, because the tree is balanced to within its skew. We
# take the first clock pin by name so that every run of a netlist picks the
# same one, and the stage constraints written by the flow keep it by name.
set core_clock_pins {}
foreach pin [all_registers -clock $core_clock -clock_pins] {
  lappend core_clock_pins [get_full_name $pin]
}
set core_clock_pins [lsort $core_clock_pins]
if {[llength $core_clock_pins] == 0} {
  error "no flop on $core_clock to time the core ports from"
}
set core_reference [get_pins [lindex $core_clock_pins 0]]

# The ADC ports face the converter and the tuner, not a unit on our tree, so
# they stay referred to the ADC clock at the port. Their 2% minimum (658 ps)
# covers the insertion delay of the small ADC tree.
set_port_delays $core_clock $core_period $core_ports $core_reference
if {[llength $adc_ports] > 0} {
  set_port_delays $adc_clock $adc_period $adc_ports {}
}

# Clock domain crossings
#
# The ADC and core clocks are asynchronous. Every crossing ends in the first
# flop of an hfs_sync chain or in a register whose source the handshake or the
# FIFO pointers hold steady, so we bound the delay to one core period instead of
# timing it against clock edges, and drop the meaningless hold check.
if {$adc_clock ne {}} {
  set adc [get_clocks $adc_clock]
  set core [get_clocks $core_clock]
  set_max_delay -ignore_clock_latency -from $adc -to $core $core_period
  set_max_delay -ignore_clock_latency -from $core -to $adc $core_period
  set_false_path -hold -from $adc -to $core
  set_false_path -hold -from $core -to $adc
}

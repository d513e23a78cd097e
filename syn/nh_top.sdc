# Niihau-FEC constraints, one 360 MHz clock for line, core and APB

set clk_period 2778
set io_max [expr {0.35 * $clk_period}]
set io_min 40

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# port delays
# In layout the ports are timed against the clock as it reaches one of the
# block's own registers. Each port connects to a register of a neighbouring
# unit at the same depth of the clock tree, so its launch or capture carries
# the same insertion delay as ours. Timed against the clock port instead,
# every input would miss hold by the whole insertion delay.
set port_clock [list -clock clk]
if {[info exists ::env(NH_LAYOUT)]} {
  set clock_pins [all_registers -clock_pins]
  if {[llength $clock_pins] > 0} {
    lappend port_clock -reference_pin [lindex $clock_pins 0]
  }
}
set_input_delay {*}$port_clock -max $io_max [all_inputs -no_clocks]
set_input_delay {*}$port_clock -min $io_min [all_inputs -no_clocks]
set_output_delay {*}$port_clock -max $io_max [all_outputs]
set_output_delay {*}$port_clock -min $io_min [all_outputs]

# rst_n asserts asynchronously, and at nh_top it reaches only the two-flop
# synchronizer. In a unit or decoder run it stands for the synchronizer's
# output, a net that stays unbuffered until placement, so synthesis does not
# time it and the black-box models carry no arcs on it. Layout (NH_LAYOUT)
# buffers the net and times its recovery and removal like any other input.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0 && ![info exists ::env(NH_LAYOUT)]} {
  set_false_path -from $reset_port
}

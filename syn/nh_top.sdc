# Niihau-FEC constraints, one 360 MHz clock for line, core and APB

set clk_period 2778
set io_max [expr {0.35 * $clk_period}]
set io_min 40
set clk_uncertainty 50

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty $clk_uncertainty [get_clocks clk]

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

# An input is credited with io_min of hold from its neighbour, so every
# output must hold that long after the clock. The output hold check adds the
# clock uncertainty, which the neighbour's run counts as well, and subtracts
# the minimum delay, so the minimum is the uncertainty less io_min (+10 ps).
set_output_delay {*}$port_clock -min [expr {$clk_uncertainty - $io_min}] [all_outputs]

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

set receiver_pin 0.51
set port_wire [expr {100 * 0.173}]
set receivers 4

# An output drives a BUFx2 input pin per receiver and 100 um of wire. A
# broadcast port counts the instances that read it at the level above
# (nh_dc's 64 column slices, its message memory and load, and its ZMAX check
# nodes, and the 15 unit and ingest-source instances that read the abort
# flags), every other port four. The rest of a broadcast net's wire is left
# to nh_dc, which is not laid out.
set zmax [expr {[info exists ::env(NH_ZMAX)] ? $::env(NH_ZMAX) : 64}]
set broadcast [dict create \
  nh_dc_ctl [dict create p1_valid 64 p1_slot 65 s1_slot 64 s4_slot 65 s4_write 64 \
    s4_rot 64 s4_zmask 64 s1_move $zmax s4_move $zmax] \
  nh_dc_load [dict create ld_slot 65] \
  nh_dc_unload [dict create ul_slot 66] \
  nh_dc_cnode [dict create s4_prod 64] \
  nh_gs_abort [dict create gs_tag_aborted 15]]

set_load [expr {$receivers * $receiver_pin + $port_wire}] [all_outputs]
if {[dict exists $broadcast $::env(DESIGN_NAME)]} {
  dict for {name fanout} [dict get $broadcast $::env(DESIGN_NAME)] {
    set ports [get_ports -quiet $name]
    if {[llength $ports] == 0} {
      error "broadcast port $name is not a port of $::env(DESIGN_NAME)"
    }
    set_load [expr {$fanout * $receiver_pin + $port_wire}] $ports
  }
}

# rst_n asserts and releases asynchronously. At nh_top it reaches the two-flop
# synchronizer, which resolves the release, and the release registers, whose
# data input the synchronizer still holds low when rst_n releases them, so
# neither release is timed against the port. The synchronizer's paths into
# the release registers are timed as data. In a unit or decoder run the port
# stands for a release register's output, a net that stays unbuffered until
# placement, so synthesis does not time it and the black-box models carry no
# arcs on it. Layout (NH_LAYOUT) buffers the net and times its recovery and
# removal against the port's input delay.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0 && ![info exists ::env(NH_LAYOUT)]} {
  set_false_path -from $reset_port
}

# Niihau-FEC constraints, one 360 MHz clock for line, core and APB

set clk_period 2778
set io_max [expr {0.35 * $clk_period}]
set io_min 40

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# port delays
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# At nh_top, rst_n asserts asynchronously and reaches only the two-flop
# synchronizer, so its pin has no timed path. In a unit run the port stands
# for that synchronizer's output, whose release is timed at the top.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}

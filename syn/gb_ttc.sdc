# Goatsbeard-TTC timing constraints, one clock at 81.92 MHz, for both builds

set clock_period 12.207
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Every port except the clock and the reset is timed against clk. We give the
# outside world 40 percent of the period on inputs and outputs at the slow
# corner, and hold a small minimum so that hold is checked on every port.
set data_inputs [all_inputs]
foreach port_name {clk rst_n} {
  set port_index [lsearch $data_inputs [get_ports $port_name]]
  if {$port_index >= 0} {
    set data_inputs [lreplace $data_inputs $port_index $port_index]
  }
}
set input_max [expr {0.4 * $clock_period}]
set output_max [expr {0.4 * $clock_period}]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min 0.5 $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min 0.0 [all_outputs]

# The reset is asserted asynchronously and released through the reset
# synchronizer, so only its removal inside the design is timed.
set_input_delay -clock clk -max $input_max [get_ports rst_n]
set_input_delay -clock clk -min 0.5 [get_ports rst_n]
set_false_path -from [get_ports rst_n]

# meas_trig is asynchronous and enters through a two-flop synchronizer.
set_false_path -from [get_ports meas_trig]

set_driving_cell -lib_cell sg13g2_buf_4 $data_inputs
set_load 0.02 [all_outputs]

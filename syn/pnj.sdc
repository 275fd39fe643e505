# asap7 time unit is the picosecond
set clock_period 1739
set input_max [expr {0.20 * $clock_period}]
set input_min 20
set output_max [expr {0.20 * $clock_period}]
set output_min 20

create_clock -name clk -period $clock_period [get_ports clk_i]

set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# rst_ni is asynchronous. At the top level it only enters the reset synchronizer, and inside a unit it
# is the synchronized reset, whose tree is built by the router and timed as recovery after placement.
set_false_path -from [get_ports rst_ni]

# asap7 time unit is the picosecond
set clock_period 1739
set input_max [expr {0.20 * $clock_period}]
set input_min 20
set output_max [expr {0.20 * $clock_period}]
# an output must hold at least as long as every input of a neighbour assumes, so its minimum is the
# negated minimum input delay
set output_min [expr {-$input_min}]

create_clock -name clk -period $clock_period [get_ports clk_i]

set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# rst_ni is cut from timing while its net still reaches every register of a unit unbuffered, because
# such a net has no delay worth timing. The layout flow lifts this exception before the clock tree
# (syn/reset_timing.tcl), once placement has built the reset tree, so recovery and removal are timed
# from there on. Where rst_ni enters the reset synchronizer it is asynchronous and stays cut.
set_false_path -from [get_ports rst_ni]

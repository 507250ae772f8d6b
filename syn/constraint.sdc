set clock_period 3125

# port timing budget of the interface specification
set input_delay_max [expr {$clock_period * 0.2}]
set input_delay_min 0
set output_delay_max [expr {$clock_period * 0.2}]
set receiver_hold 50

create_clock -name clk -period $clock_period [get_ports clk]

set_input_delay -max $input_delay_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_delay_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_delay_max -clock clk [all_outputs]

# The minimum output delay is negative, so an output must stay unchanged for
# the receiver's hold time after the clock edge.
set_output_delay -min [expr {-$receiver_hold}] -clock clk [all_outputs]

# ASAP7 times in picoseconds: 2778 ps is 360 MHz
set clock_period 2778
set input_max [expr {0.3 * $clock_period}]
set output_max [expr {0.3 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]
# hold is checked on one edge after the clock tree is built, so it takes a smaller margin than setup
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

set_input_delay -clock clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -min 20 [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]

# the reset fans out unbuffered until placement, so it is timed from clock tree synthesis on
set_false_path -from [get_ports rst_n]

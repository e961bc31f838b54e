# ASAP7 times in picoseconds: 2778 ps is 360 MHz
set clock_period 2778
set input_max [expr {0.3 * $clock_period}]
set output_max [expr {0.3 * $clock_period}]

# the 64 macros make a die whose clock tree is about 670 ps deep at the slow
# corner, and the registers beyond every port sit at the same depth of the
# chip's balanced tree, so the ports are timed against a virtual clock that
# arrives that late. The clock takes the same ideal latency until its tree is
# built. The value is the slow corner's, so fast-corner hold at the outputs is
# checked against a later neighbour than the chip will have.
set tree_latency 650

create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name port_clk -period $clock_period
set_clock_latency -source $tree_latency [get_clocks port_clk]
set_clock_latency $tree_latency [get_clocks clk]

# hold is checked on one edge after the clock tree is built, so it takes a smaller margin than setup
set_clock_uncertainty -setup 50 [get_clocks {clk port_clk}]
set_clock_uncertainty -hold 10 [get_clocks {clk port_clk}]

set_input_delay -clock port_clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock port_clk -min 20 [all_inputs -no_clocks]
set_output_delay -clock port_clk -max $output_max [all_outputs]
set_output_delay -clock port_clk -min -20 [all_outputs]

# the reset fans out unbuffered until placement, so it is timed from clock tree synthesis on
set_false_path -from [get_ports rst_n]

# ASAP7 libraries time in picoseconds: 2778 ps is 360 MHz
set clock_period 2778
set io_budget [expr {0.3 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set_input_delay -clock clk -max $io_budget [all_inputs -no_clocks]
set_input_delay -clock clk -min 20 [all_inputs -no_clocks]
set_output_delay -clock clk -max $io_budget [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# the reset is left untimed until placement buffers it
set_false_path -from [get_ports rst_n]

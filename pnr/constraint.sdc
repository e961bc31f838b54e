# ASAP7 times in picoseconds: 2778 ps is 360 MHz
set clock_period 2778
set input_max [expr {0.3 * $clock_period}]
set output_max [expr {0.3 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]
# hold is checked on one edge after the clock tree is built, so it takes a smaller margin than setup
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# The units beyond every port are clocked by the same balanced tree of the
# chip, so their registers see the clock as late as this unit's own do. Port
# delays therefore count from the clock's arrival at one flop of the unit,
# which is the depth of the unit's tree at each corner once the tree is built,
# and the ideal clock before. One flop stands for every neighbour, and the skew
# between leaves is left to the uncertainty. Macros are passed over because
# their clock pins are balanced against an insertion delay of their own.
set port_clock_pin {}
foreach pin [all_registers -clock clk -clock_pins -edge_triggered] {
  if {![get_property [get_cells -of_objects $pin] is_memory]} {
    set port_clock_pin $pin
    break
  }
}
set port_reference {}
if {[llength $port_clock_pin]} {
  set port_reference [list -reference_pin $port_clock_pin]
}

set_input_delay -clock clk {*}$port_reference -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk {*}$port_reference -min 20 [all_inputs -no_clocks]
set_output_delay -clock clk {*}$port_reference -max $output_max [all_outputs]
set_output_delay -clock clk {*}$port_reference -min -20 [all_outputs]

# the reset fans out unbuffered until placement, so it is timed from clock tree synthesis on
set_false_path -from [get_ports rst_n]

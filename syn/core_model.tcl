# core timing and its Liberty model, with MODEL_NETLIST, MODEL_LIB and RAM_MACROS set
source [file dirname [info script]]/timing_common.tcl
read_slow_corner
read_verilog $::env(MODEL_NETLIST)
link_design msw_core
read_sdc [file dirname [info script]]/msw.sdc

# The model is written before the port paths are cut below, or it would lose its port arcs.
write_timing_model -library_name msw_core_model -cell_name msw_core $::env(MODEL_LIB)
if {![file exists $::env(MODEL_LIB)]} {
  puts "core timing: no model written"
  exit 1
}

# unit figure against the port budgets, and each port bit for the model's fit
write_port_slack [file dirname $::env(MODEL_LIB)]/netlist_ports.txt
set path_end [worst_path_end]
if {$path_end == {}} {
  puts "core timing: no path timed"
  exit 1
}
puts "core timing, port budgets: [describe_path $path_end {}]"
report_checks -path_delay max -format end -group_path_count 10

# In the default build the core's pins are timed through the model in the top, so the
# paths from and to its ports are cut here and only the core's own paths remain.
set_false_path -from [all_inputs -no_clocks]
set_false_path -to [all_outputs]
set path_end [worst_path_end]
if {$path_end == {}} {
  puts "core timing: no internal path timed"
  exit 1
}
puts "core timing, internal: [describe_path $path_end {}]"
report_checks -path_delay max -fields {fanout}
report_checks -path_delay max -format end -group_path_count 20

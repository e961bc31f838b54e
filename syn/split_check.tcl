# top-level netlist with the core models, with TOP_NETLIST, MODEL_LIB and RAM_MACROS set
source [file dirname [info script]]/timing_common.tcl
read_slow_corner
read_liberty $::env(MODEL_LIB)
read_verilog $::env(TOP_NETLIST)
link_design msw_top
read_sdc [file dirname [info script]]/msw.sdc

set core_pins [get_pins -hierarchical gen_core*u_core/*]
if {[llength $core_pins] == 0} {
  puts "top timing: no core model in the netlist"
  exit 1
}

# every path of the top
set path_end [worst_path_end]
if {$path_end == {}} {
  puts "top timing: no path timed"
  exit 1
}
puts "top timing, all paths: [describe_path $path_end msw_core]"
report_checks -path_delay max -fields {fanout}
report_checks -path_delay max -format end -group_path_count 20

# paths through a core pin
set path_end [worst_path_end -through $core_pins]
if {$path_end == {}} {
  puts "top timing: no path through a core pin"
  exit 1
}
puts "top timing, through a core pin: [describe_path $path_end msw_core]"
report_checks -path_delay max -through $core_pins -fields {fanout}
report_checks -path_delay max -through $core_pins -format end -group_path_count 20

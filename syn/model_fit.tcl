# the core's model alone in a wrapper of the core's ports, with MODEL_LIB, MODEL_WRAPPER and
# RAM_MACROS set
source [file dirname [info script]]/timing_common.tcl
read_slow_corner
read_liberty $::env(MODEL_LIB)
read_verilog $::env(MODEL_WRAPPER)
link_design msw_core_fit
read_sdc [file dirname [info script]]/msw.sdc

if {[llength [get_cells -filter "ref_name == msw_core" *]] != 1} {
  puts "model fit: no core model in the wrapper"
  exit 1
}
write_port_slack [file dirname $::env(MODEL_LIB)]/model_ports.txt
puts "model fit: port slack written"

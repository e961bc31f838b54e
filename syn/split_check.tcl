# paths through the core models of the top-level netlist, run by the timing
# engine with TOP_NETLIST, MODEL_LIB, MODEL_DERATE and RAM_MACROS set
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}

foreach name $cell_libs {
  read_liberty $lib_dir/$name
}
foreach macro $::env(RAM_MACROS) {
  read_liberty $lib_dir/$macro.lib
}
read_liberty $::env(MODEL_LIB)
read_verilog $::env(TOP_NETLIST)
link_design msw_top
read_sdc [file dirname [info script]]/msw.sdc
set_timing_derate -late -cell_delay $::env(MODEL_DERATE)

set core_pins [get_pins -hierarchical gen_core*u_core/*]
if {[llength $core_pins] == 0} {
  puts "crossing paths: no core model in the netlist"
  exit 1
}

# worst path through any core pin
set ends [find_timing_paths -path_delay max -through $core_pins -group_path_count 1]
if {[llength $ends] == 0} {
  puts "crossing paths: none timed"
  exit 1
}
set path_end [lindex $ends 0]
set path [$path_end path]
set pins [lreverse [$path pins]]
set start [[$path start_path] pin]
set pins [lrange $pins [lsearch -exact $pins $start] end]

# the launching pin counts as no level
set levels 0
set crossed {}
foreach pin $pins {
  if {[get_property $pin is_port]} {
    continue
  }
  if {$pin != $start && [get_property $pin direction] == "output"} {
    incr levels
  }
  if {[get_property [get_cells -of_objects $pin] ref_name] == "msw_core"} {
    lappend crossed [get_full_name $pin]
  }
}
puts [format "crossing paths: worst setup slack %.1f ps from %s to %s, %d logic levels, through %s" \
  [expr {[$path_end slack] * 1e12}] [get_full_name [lindex $pins 0]] [get_full_name [lindex $pins end]] \
  $levels [join $crossed ", "]]
report_checks -path_delay max -through $core_pins -fields {fanout}
report_checks -path_delay max -through $core_pins -format end -group_path_count 20

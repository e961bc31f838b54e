# timing model of a synthesized core for the top-level synthesis, run by the
# timing engine with MODEL_NETLIST, MODEL_LIB, MODEL_DERATE and RAM_MACROS set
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
read_verilog $::env(MODEL_NETLIST)
link_design msw_core
read_sdc [file dirname [info script]]/msw.sdc

# slack of the core under the derate that the model is scaled by, in ps
set cell_derate $::env(MODEL_DERATE)
set_timing_derate -late -cell_delay $cell_derate
set worst [expr {[sta::worst_slack_cmd max] * 1e12}]
puts [format "core model: cell derate %.2f, worst setup slack %.1f ps" $cell_derate $worst]
report_checks -path_delay max -format end -group_path_count 5

# the model is written without the derate
unset_timing_derate
write_timing_model -library_name msw_core_model -cell_name msw_core $::env(MODEL_LIB)
if {![file exists $::env(MODEL_LIB)]} {
  puts "core model: no model written"
  exit 1
}

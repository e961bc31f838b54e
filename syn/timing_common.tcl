# slow corner libraries and path summaries shared by the timing scripts
proc read_slow_corner {} {
  set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
  foreach name {
    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  } {
    read_liberty $lib_dir/$name
  }
  foreach macro $::env(RAM_MACROS) {
    read_liberty $lib_dir/$macro.lib
  }
}

# One line for a path end: slack in ps, start and end pins, logic levels and the pins it
# crosses on cells of the given library cell. The launching cell counts as no level.
proc describe_path {path_end crossed_cell} {
  set path [$path_end path]
  set pins [lreverse [$path pins]]
  set start [[$path start_path] pin]
  set pins [lrange $pins [lsearch -exact $pins $start] end]
  set start_cell {}
  if {![get_property $start is_port]} {
    set start_cell [get_full_name [get_cells -of_objects $start]]
  }

  set levels 0
  set crossed {}
  foreach pin $pins {
    if {[get_property $pin is_port]} {
      continue
    }
    set cell [get_cells -of_objects $pin]
    if {[get_property $pin direction] == "output" && [get_full_name $cell] != $start_cell} {
      incr levels
    }
    if {[get_property $cell ref_name] == $crossed_cell} {
      lappend crossed [get_full_name $pin]
    }
  }

  set line [format "worst setup slack %.1f ps from %s to %s, %d logic levels" \
    [expr {[$path_end slack] * 1e12}] [get_full_name [lindex $pins 0]] [get_full_name [lindex $pins end]] $levels]
  if {[llength $crossed] > 0} {
    append line ", through [join $crossed {, }]"
  }
  return $line
}

# worst path end of the design, or of the paths through the given pins
proc worst_path_end {args} {
  set ends [find_timing_paths -path_delay max -group_path_count 1 {*}$args]
  if {[llength $ends] == 0} {
    return {}
  }
  set worst [lindex $ends 0]
  foreach path_end $ends {
    if {[$path_end slack] < [$worst slack]} {
      set worst $path_end
    }
  }
  return $worst
}

# worst setup slack at every port bit but the clock, one line each, "none" where no path is timed
proc write_port_slack {file_name} {
  set out [open $file_name w]
  foreach port [get_ports *] {
    set name [get_full_name $port]
    if {$name == "clk"} {
      continue
    }
    if {[get_property $port direction] == "input"} {
      set ends [find_timing_paths -path_delay max -from $port -group_path_count 1]
    } else {
      set ends [find_timing_paths -path_delay max -to $port -group_path_count 1]
    }
    if {[llength $ends] == 0} {
      puts $out "$name none"
    } else {
      puts $out [format "%s %.2f" $name [expr {[[lindex $ends 0] slack] * 1e12}]]
    }
  }
  close $out
}

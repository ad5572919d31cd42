source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] reset.tcl]

# stage selects the database, synth or route
set stage $::env(SQ_STAGE)
set out_dir $::env(SQ_TIMING_DIR)
file mkdir $out_dir

if { $stage == "synth" } {
  load_design 1_synth.odb 1_synth.sdc
} elseif { $stage == "route" } {
  load_design 5_route.odb 5_route.sdc
  set_propagated_clock [all_clocks]
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  # The extraction is kept in the database, and the timer takes it only from a parasitics file.
  write_spef $out_dir/route.spef
  read_spef $out_dir/route.spef
} else {
  error "unknown stage $stage"
}

set start [clock seconds]

# Each report is timed in the log, because the larger array units spend tens of minutes here.
proc to_file { name body } {
  global out_dir start
  sta::redirect_file_begin $out_dir/$name
  uplevel 1 $body
  sta::redirect_file_end
  puts "sta: $name written after [expr {[clock seconds] - $start}] s"
}

# cells, area and macros
to_file design.rpt {
  set block [ord::get_db_block]
  set macros [dict create]
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { [$master isBlock] } {
      dict incr macros [$master getName]
    }
  }
  puts "instances [llength [$block getInsts]]"
  report_design_area
  dict for {name count} $macros {
    puts "macro $name $count"
  }
}

# The routed database carries the port delays that the flow used, and one mode for both corners.
# Each corner is timed with the SDC read again for that corner alone, so that every corner has its
# own insertion delay.
proc read_corner_sdc { corner } {
  global sq_corner
  set sq_corner $corner
  read_sdc $::env(SDC_FILE)
  unset sq_corner
  set_propagated_clock [all_clocks]
}

# unique value of each port delay as the timer holds it, read back from its own SDC
proc port_delays { corner } {
  global out_dir in_max in_min out_max out_min
  set file $out_dir/ports_$corner.sdc
  write_sdc -no_timestamp $file
  set values [dict create]
  set channel [open $file]
  while { [gets $channel line] >= 0 } {
    if { ![regexp {^set_(input|output)_delay (\S+) } $line -> side value] } {
      continue
    }
    set bounds {min max}
    regexp { -(min|max) } $line -> bounds
    foreach bound $bounds {
      dict lappend values ${side}_$bound [format %.1f $value]
    }
  }
  close $channel
  set ports(input) [llength [all_inputs -no_clocks]]
  set ports(output) [llength [all_outputs]]
  set base [dict create input_max $in_max input_min $in_min output_max $out_max output_min $out_min]
  puts "corner $corner"
  puts "insertion [format %.1f [sq_insertion $corner]]"
  foreach key {input_max input_min output_max output_min} {
    set side [lindex [split $key _] 0]
    set seen {}
    if { [dict exists $values $key] } {
      set seen [dict get $values $key]
    }
    set unique [lsort -unique $seen]
    set applied [expr {[llength $unique] == 1 ? [lindex $unique 0] : "mixed"}]
    puts "$key $applied base [format %.1f [dict get $base $key]] ports [llength $seen] of $ports($side)"
  }
}

# earliest and latest clock arrival at the registers and macro clock pins, rising edge, as lines of
# a report (the latency report is taken as a string, which cannot nest in a report file)
proc clock_arrival { corner } {
  sta::redirect_string_begin
  report_clock_latency -scenes $corner -digits 1
  set text [sta::redirect_string_end]
  set lines [list "corner $corner"]
  set edge ""
  foreach line [split $text "\n"] {
    if { [regexp {^(rise|fall) -> (rise|fall)} $line -> from to] } {
      set edge $from$to
    } elseif { $edge == "riserise" } {
      # the earliest figure stands in the first column, the latest in the second
      if { [regexp {^\s*(\S+)\s\s+network latency (\S+)} $line -> value pin] } {
        lappend lines "earliest_pin $value $pin"
      } elseif { [regexp {^\s*(\S+) network latency (\S+)} $line -> value pin] } {
        lappend lines "latest_pin $value $pin"
      } elseif { [regexp {^\s*(\S+)\s+(\S+) latency$} $line -> early late] } {
        lappend lines "earliest $early" "latest $late"
      }
    }
  }
  return $lines
}

# slack per corner
foreach corner $::env(CORNERS) {
  if { $stage == "route" } {
    read_corner_sdc $corner
    to_file ports_$corner.rpt {
      port_delays $corner
    }
    set arrival [clock_arrival $corner]
    to_file clock_$corner.rpt {
      puts [join $arrival "\n"]
    }
  }
  to_file slack_$corner.rpt {
    puts "corner $corner"
    set scene [sta::find_scene $corner]
    puts "setup_wns [sta::format_time [sta::worst_slack_scene $scene max] 1]"
    puts "setup_tns [sta::format_time [sta::total_negative_slack_scene_cmd $scene max] 1]"
    puts "hold_wns [sta::format_time [sta::worst_slack_scene $scene min] 1]"
    puts "hold_tns [sta::format_time [sta::total_negative_slack_scene_cmd $scene min] 1]"
    set worst [find_timing_paths -path_delay min -to [all_outputs] -scenes $corner \
      -group_path_count 1]
    if { [llength $worst] == 1 } {
      puts "output_hold_wns [sta::format_time [$worst slack] 1]"
    }
  }
  # paths from the reset port, which the whole-design timing takes from the run's model
  if { $stage == "synth" && [llength [get_ports -quiet i_rst_n]] } {
    to_file reset_$corner.rpt {
      reset_figures $corner [get_ports i_rst_n]
    }
  }
  to_file setup_paths_$corner.rpt {
    report_checks -path_delay max -scenes $corner -group_path_count 10 \
      -endpoint_path_count 1 -fields {fanout cap slew} -digits 1
  }
  to_file hold_paths_$corner.rpt {
    report_checks -path_delay min -scenes $corner -group_path_count 10 \
      -endpoint_path_count 1 -digits 1
  }
}

if { $stage == "synth" } {
  # The whole-design timing reads one model of the run per corner. The model is written before
  # the port paths are cut below, and with the port delays of the SDC set aside by the command.
  if { $::env(SQ_MODEL) } {
    foreach corner $::env(CORNERS) {
      to_file model_$corner.log {
        write_timing_model -scene $corner -library_name $::env(DESIGN_NAME)_$corner \
          -cell_name $::env(DESIGN_NAME) $out_dir/model_$corner.lib
      }
    }
  }

  # Paths from and to the ports are timed in the whole design, so the run itself is judged on the
  # paths between its own registers and macros.
  set_false_path -from [all_inputs -no_clocks]
  set_false_path -to [all_outputs]
  foreach corner $::env(CORNERS) {
    to_file internal_$corner.rpt {
      set scene [sta::find_scene $corner]
      puts "corner $corner"
      puts "setup_wns [sta::format_time [sta::worst_slack_scene $scene max] 1]"
      puts "setup_tns [sta::format_time [sta::total_negative_slack_scene_cmd $scene max] 1]"
      report_checks -path_delay max -scenes $corner -group_path_count 10 \
        -endpoint_path_count 1 -fields {fanout cap slew} -digits 1
    }
  }
}

# routing completeness
if { $stage == "route" } {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net getSigType] != "SIGNAL" || [$net isSpecial] } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    if { [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
  to_file route.rpt {
    puts "unrouted_nets $unrouted"
  }
  # Drivers without parasitics are allowed only where nothing loads them (unused input bits and
  # the clock tree's dummy loads).
  sta::redirect_file_begin $out_dir/annotation.log
  report_parasitic_annotation -report_unannotated
  sta::redirect_file_end
  set loaded 0
  set unloaded 0
  set found 0
  set listing [open $out_dir/annotation.log]
  foreach line [split [read $listing] "\n"] {
    if { [regexp {^Found (\d+) (partially )?unannotated drivers} $line -> count] } {
      incr found $count
      continue
    }
    if { ![regexp {^ (\S+)$} $line -> name] } {
      continue
    }
    # a port's net carries the port's name
    set net [get_nets -quiet $name]
    if { ![llength [get_ports -quiet $name]] } {
      set net [get_nets -quiet -of_objects [get_pins -quiet $name]]
    }
    set loads 0
    if { [llength $net] } {
      set loads [llength [get_pins -quiet -of_objects $net -filter "direction == input"]]
      incr loads [llength [get_ports -quiet -of_objects $net -filter "direction == output"]]
    }
    if { $loads > 0 } {
      incr loaded
      puts "sta: driver $name has $loads loads and no parasitics"
    } else {
      incr unloaded
    }
  }
  close $listing
  # every driver that the report counts must have been read from its listing
  if { $loaded + $unloaded != $found } {
    error "$found drivers without parasitics counted, [expr {$loaded + $unloaded}] listed"
  }
  to_file parasitics.rpt {
    puts "unannotated_loaded $loaded"
    puts "unannotated_unloaded $unloaded"
  }
}

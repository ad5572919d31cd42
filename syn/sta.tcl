source $::env(SCRIPTS_DIR)/load.tcl

# stage selects the database, synth or route
set stage $::env(SQ_STAGE)
set out_dir $::env(SQ_TIMING_DIR)
file mkdir $out_dir

if { $stage == "synth" } {
  load_design 1_synth.odb 1_synth.sdc
  # The reset net is not buffered before placement, so its paths are timed only after layout.
  set_false_path -from [get_ports i_rst_n]
} elseif { $stage == "route" } {
  load_design 5_route.odb 5_route.sdc
  set_propagated_clock [all_clocks]
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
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

# slack per corner
foreach corner $::env(CORNERS) {
  to_file slack_$corner.rpt {
    puts "corner $corner"
    set scene [sta::find_scene $corner]
    puts "setup_wns [sta::format_time [sta::worst_slack_scene $scene max] 1]"
    puts "setup_tns [sta::format_time [sta::total_negative_slack_scene_cmd $scene max] 1]"
    puts "hold_wns [sta::format_time [sta::worst_slack_scene $scene min] 1]"
    puts "hold_tns [sta::format_time [sta::total_negative_slack_scene_cmd $scene min] 1]"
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
}

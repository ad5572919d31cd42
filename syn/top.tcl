set out_dir $::env(SQ_TIMING_DIR)
set model_dir $::env(SQ_MODEL_DIR)
set units $::env(SQ_BLACKBOXES)
file mkdir $out_dir

# A unit without a model at every corner is timed as an empty box. Its paths are then missing,
# which design.rpt lists and report.sh fails on.
set missing {}
foreach unit $units {
  foreach corner $::env(CORNERS) {
    if { ![file exists $model_dir/$unit/model_$corner.lib] && [lsearch $missing $unit] < 0 } {
      lappend missing $unit
    }
  }
}

# cells of the corner and one model per unit
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
  foreach unit $units {
    if { [lsearch $missing $unit] < 0 } {
      read_liberty -corner $corner $model_dir/$unit/model_$corner.lib
    }
  }
}

# Yosys writes the parameters of a black box on its instance, which OpenSTA does not read, and
# the models were made at the same values, so the parameter lists are dropped.
set netlist [open $::env(RESULTS_DIR)/1_2_yosys.v]
set text [read $netlist]
close $netlist
set dropped [regsub -all {\n  (sq_\w+) #\((?:\n    [^\n]*)*\n  \) } $text "\n  \\1 " text]
set netlist [open $out_dir/glue.v w]
puts -nonewline $netlist $text
close $netlist
puts "top: parameters dropped on $dropped instances"
read_verilog $out_dir/glue.v

if { $missing == {} } {
  link_design -no_black_boxes $::env(DESIGN_NAME)
} else {
  link_design $::env(DESIGN_NAME)
}
read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc

# The reset net is not buffered before placement, as in every run of the split.
set_false_path -from [get_ports i_rst_n]

set start [clock seconds]

proc to_file { name body } {
  global out_dir start
  sta::redirect_file_begin $out_dir/$name
  uplevel 1 $body
  sta::redirect_file_end
  puts "top: $name written after [expr {[clock seconds] - $start}] s"
}

# unit of a path end, from the model it belongs to or from the module of the glue logic
proc unit_of { pin } {
  global units
  if { [get_property $pin is_port] } {
    return port
  }
  set cell [get_cells -of_objects $pin]
  set ref [get_property $cell ref_name]
  if { [lsearch -exact $units $ref] >= 0 } {
    return $ref
  }
  if { [string match {u_array.*} [get_full_name $cell]] } {
    return sq_array
  }
  return sq_top
}

proc slack_figures { corner } {
  set scene [sta::find_scene $corner]
  puts "corner $corner"
  puts "setup_wns [sta::format_time [sta::worst_slack_scene $scene max] 1]"
  puts "setup_tns [sta::format_time [sta::total_negative_slack_scene_cmd $scene max] 1]"
  puts "hold_wns [sta::format_time [sta::worst_slack_scene $scene min] 1]"
  puts "hold_tns [sta::format_time [sta::total_negative_slack_scene_cmd $scene min] 1]"
}

proc path_table { corner check } {
  set delay [expr {$check == "setup" ? "max" : "min"}]
  foreach path_end [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 20 \
                      -endpoint_path_count 1 -sort_by_slack] {
    set from [get_property $path_end startpoint]
    set to [get_property $path_end endpoint]
    puts [format "%s %.1f %s %s %s %s" $check [get_property $path_end slack] \
      [unit_of $from] [unit_of $to] [get_full_name $from] [get_full_name $to]]
  }
}

# glue cells and the instances that the models stand for
to_file design.rpt {
  set glue 0
  set area 0.0
  foreach unit $missing {
    puts "missing $unit"
  }
  foreach cell [get_cells *] {
    set ref [get_property $cell ref_name]
    if { [lsearch -exact $missing $ref] >= 0 } {
      puts "empty [get_full_name $cell] $ref"
    } elseif { [lsearch -exact $units $ref] >= 0 } {
      puts "model [get_full_name $cell] $ref"
    } else {
      incr glue
      set area [expr {$area + [get_property [lindex [get_lib_cells */$ref] 0] area]}]
    }
  }
  puts "instances $glue"
  puts [format "area %.1f" $area]
}

# every path of the design, with the port delays of the SDC at the ports of the top
foreach corner $::env(CORNERS) {
  to_file slack_$corner.rpt {
    slack_figures $corner
  }
  to_file paths_$corner.rpt {
    path_table $corner setup
    path_table $corner hold
  }
  to_file setup_paths_$corner.rpt {
    report_checks -path_delay max -scenes $corner -group_path_count 20 \
      -endpoint_path_count 1 -fields {fanout cap slew} -digits 1
  }
  to_file hold_paths_$corner.rpt {
    report_checks -path_delay min -scenes $corner -group_path_count 20 \
      -endpoint_path_count 1 -digits 1
  }
}

# The worst setup path of every endpoint is split into the delay inside the start unit (clock to
# the unit's output), the glue between the units and the setup requirement inside the end unit,
# and the largest of each is kept for every pair of units.
proc unit_pairs { corner } {
  set period [get_property [get_clocks i_clk] period]
  set pairs [dict create]
  foreach path_end [find_timing_paths -path_delay max -scenes $corner -group_path_count 1000000 \
                      -endpoint_path_count 1] {
    set points [get_property $path_end points]
    if { [llength $points] < 2 } {
      continue
    }
    set key "[unit_of [get_property $path_end startpoint]] [unit_of [get_property $path_end endpoint]]"
    set launch [get_property [lindex $points 1] arrival]
    set glue [expr {[get_property [lindex $points end] arrival] - $launch}]
    set capture [expr {$period - [get_property [lindex $points end] required]}]
    set slack [get_property $path_end slack]
    if { [dict exists $pairs $key] } {
      lassign [dict get $pairs $key] count worst most_launch most_glue most_capture
      dict set pairs $key [list [incr count] [expr {min($worst, $slack)}] \
        [expr {max($most_launch, $launch)}] [expr {max($most_glue, $glue)}] \
        [expr {max($most_capture, $capture)}]]
    } else {
      dict set pairs $key [list 1 $slack $launch $glue $capture]
    }
  }
  dict for {key value} $pairs {
    lassign $value count worst launch glue capture
    puts [format "pair %s %d %.1f %.1f %.1f %.1f" $key $count $worst $launch $glue $capture]
  }
}

# the same without the ports of the top, which leaves the paths between units
set_false_path -from [all_inputs -no_clocks]
set_false_path -to [all_outputs]
foreach corner $::env(CORNERS) {
  to_file inter_$corner.rpt {
    slack_figures $corner
    path_table $corner setup
    unit_pairs $corner
  }
}

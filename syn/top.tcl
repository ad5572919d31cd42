source [file join [file dirname [info script]] reset.tcl]

set out_dir $::env(SQ_TIMING_DIR)
set model_dir $::env(SQ_MODEL_DIR)
set units $::env(SQ_BLACKBOXES)
set netlist_units $::env(SQ_NETLIST_UNITS)
file mkdir $out_dir

proc netlist_of { unit } {
  return $::env(SQ_UNIT_RESULTS)/${unit}_d16/base/1_2_yosys.v
}

# A unit without its model at every corner, or without its netlist, is timed as an empty box. Its
# paths are then missing, which design.rpt lists and report.sh fails on.
set missing {}
foreach unit $units {
  if { [lsearch -exact $netlist_units $unit] >= 0 } {
    if { ![file exists [netlist_of $unit]] } {
      lappend missing $unit
    }
    continue
  }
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
    if { [lsearch $missing $unit] < 0 && [lsearch -exact $netlist_units $unit] < 0 } {
      read_liberty -corner $corner $model_dir/$unit/model_$corner.lib
    }
  }
}

# Yosys writes the parameters of a black box on its instance, which OpenSTA does not read, and
# the runs were synthesized at the same values, so the parameter lists are dropped.
set netlist [open $::env(RESULTS_DIR)/1_2_yosys.v]
set text [read $netlist]
close $netlist
set dropped [regsub -all {\n  (sq_\w+) #\((?:\n    [^\n]*)*\n  \) } $text "\n  \\1 " text]
set netlist [open $out_dir/glue.v w]
puts -nonewline $netlist $text
close $netlist
puts "top: parameters dropped on $dropped instances"
read_verilog $out_dir/glue.v
foreach unit $netlist_units {
  if { [lsearch $missing $unit] < 0 } {
    read_verilog [netlist_of $unit]
  }
}

if { $missing == {} } {
  link_design -no_black_boxes $::env(DESIGN_NAME)
} else {
  link_design $::env(DESIGN_NAME)
}
read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc

# The netlists have no wires, so the reset's way across the die is charged to the nets of its
# stages: from the port to the first stage, from it to the copies and the closing gates at the
# ports, and from each copy to its unit. The layout places the first stage at the centre of the die
# and each copy at its unit, so none of these ways is longer than from the centre of the die to a
# corner, the delay of a buffered net measured by make reset-tree (SQ_RESET_REACH_<corner>, ps).
proc reset_stage { pattern count } {
  set cells {}
  foreach cell [get_cells *] {
    if { [regexp $pattern [get_full_name $cell]] } {
      lappend cells $cell
    }
  }
  if { [llength $cells] != $count } {
    error "[llength $cells] reset registers match $pattern, expected $count"
  }
  return $cells
}

# leaf loads of a net, through the hierarchical pins of the units read as netlists
proc leaf_loads { net } {
  set loads {}
  foreach pin [get_pins -of_objects $net -filter "direction == input"] {
    if { [get_property $pin is_hierarchical] } {
      set inside [get_nets -quiet [get_full_name $pin]]
      if { ![llength $inside] } {
        error "no net inside [get_full_name $pin]"
      }
      lappend loads {*}[leaf_loads $inside]
    } else {
      lappend loads $pin
    }
  }
  return $loads
}

proc charge_reset_net { driver net } {
  set loads [leaf_loads $net]
  if { ![llength $loads] } {
    error "reset driver [get_full_name $driver] has no loads"
  }
  foreach corner $::env(CORNERS) {
    set reach $::env(SQ_RESET_REACH_$corner)
    if { ![string is double -strict $reach] || $reach <= 0 } {
      error "no reach of the reset at $corner ($reach)"
    }
    foreach load $loads {
      set_assigned_delay -net -max -scene $corner -from $driver -to $load $reach
    }
  }
}

# the first stage is the one register that the port drives
set port_loads [get_pins -of_objects [get_nets i_rst_n] -filter "direction == input"]
if { [llength $port_loads] != 1 } {
  error "i_rst_n drives [llength $port_loads] pins, expected the first reset stage alone"
}
charge_reset_net [get_ports i_rst_n] [get_nets i_rst_n]
foreach cell [concat [get_cells -of_objects $port_loads] \
                [reset_stage {^u_reset\.g_copy\[[0-9]+\]\.rst_n_r} $::env(SQ_RESET_COPIES)]] {
  set driver [get_pins -of_objects $cell -filter "direction == output"]
  if { [llength $driver] != 1 } {
    error "reset register [get_full_name $cell] has [llength $driver] outputs"
  }
  charge_reset_net $driver [get_nets -of_objects $driver]
}

set start [clock seconds]

proc to_file { name body } {
  global out_dir start
  sta::redirect_file_begin $out_dir/$name
  uplevel 1 $body
  sta::redirect_file_end
  puts "top: $name written after [expr {[clock seconds] - $start}] s"
}

# unit of every instance at the top of the netlist, glue cells by the module they came from
set unit_of_instance [dict create]
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set ref [get_property $cell ref_name]
  if { [lsearch -exact $units $ref] >= 0 } {
    dict set unit_of_instance $name $ref
  } elseif { [string match {u_array.*} $name] } {
    dict set unit_of_instance $name sq_array
  } else {
    dict set unit_of_instance $name sq_top
  }
}

proc instance_of { pin } {
  set name [get_full_name $pin]
  set slash [string first / $name]
  if { $slash < 0 } {
    return $name
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

proc unit_of { pin } {
  global unit_of_instance
  if { [get_property $pin is_port] } {
    return port
  }
  return [dict get $unit_of_instance [instance_of $pin]]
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

# A path that leaves one instance for another is split into the delay inside the start instance
# (up to its last pin there), the delay between the two (glue and any unit passed through), and
# the rest inside the end instance with its setup time.
# The largest of each is kept for every pair of units.
set pairs [dict create]
proc add_pairs { path_ends } {
  global pairs
  set period [get_property [get_clocks i_clk] period]
  foreach path_end $path_ends {
    set from [instance_of [get_property $path_end startpoint]]
    set to [instance_of [get_property $path_end endpoint]]
    if { $from == $to } {
      continue
    }
    set points [get_property $path_end points]
    set last [expr {[llength $points] - 1}]
    set exit 0
    while { $exit < $last && [instance_of [get_property [lindex $points $exit+1] pin]] == $from } {
      incr exit
    }
    set entry $last
    while { $entry > $exit + 1 && [instance_of [get_property [lindex $points $entry-1] pin]] == $to } {
      incr entry -1
    }
    # The required time of a point is not kept by a search through -through, so the capture
    # delay is taken from the slack of the path end. Clocks are ideal.
    set slack [get_property $path_end slack]
    set launch [get_property [lindex $points $exit] arrival]
    set enter [get_property [lindex $points $entry] arrival]
    set glue [expr {$enter - $launch}]
    set capture [expr {$period - $slack - $enter}]
    set key "[unit_of [get_property $path_end startpoint]] [unit_of [get_property $path_end endpoint]]"
    if { [dict exists $pairs $key] } {
      lassign [dict get $pairs $key] count worst most_launch most_glue most_capture
      dict set pairs $key [list [incr count] [expr {min($worst, $slack)}] \
        [expr {max($most_launch, $launch)}] [expr {max($most_glue, $glue)}] \
        [expr {max($most_capture, $capture)}]]
    } else {
      dict set pairs $key [list 1 $slack $launch $glue $capture]
    }
  }
}

# The worst path of every endpoint, and for a unit read as a netlist also the worst paths into
# and out of it, which the paths inside it would otherwise hide.
proc unit_pairs { corner } {
  global pairs netlist_units missing
  set pairs [dict create]
  add_pairs [find_timing_paths -path_delay max -scenes $corner -group_path_count 1000000 \
               -endpoint_path_count 1]
  foreach cell [get_cells *] {
    set ref [get_property $cell ref_name]
    if { [lsearch -exact $netlist_units $ref] < 0 || [lsearch -exact $missing $ref] >= 0 } {
      continue
    }
    foreach direction {input output} {
      set pins [get_pins -of_objects $cell -filter "direction == $direction"]
      add_pairs [find_timing_paths -path_delay max -scenes $corner -through $pins \
                   -group_path_count 100000 -endpoint_path_count 1]
    }
  }
  dict for {key value} $pairs {
    lassign $value count worst launch glue capture
    puts [format "pair %s %d %.1f %.1f %.1f %.1f" $key $count $worst $launch $glue $capture]
  }
}

# glue cells and the instances of the units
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
    } elseif { [lsearch -exact $netlist_units $ref] >= 0 } {
      puts "netlist [get_full_name $cell] $ref"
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

# The reset from its port, and through the reset pin of every unit instance, so that a unit that
# the reset does not reach in one cycle, or reaches through no timed path, shows by name.
foreach corner $::env(CORNERS) {
  to_file reset_$corner.rpt {
    reset_figures $corner [get_ports i_rst_n]
    foreach pin [get_pins */i_rst_n] {
      set figures {}
      foreach delay {max min} {
        set worst [find_timing_paths -path_delay $delay -through $pin -scenes $corner \
                     -group_path_count 1 -endpoint_path_count 1]
        lappend figures [expr {[llength $worst] ? [format %.1f [get_property $worst slack]] : "none"}]
      }
      puts "reset_pin [get_full_name [get_cells -of_objects $pin]] [join $figures]"
    }
  }
}

# the same without the ports of the top, which leaves the paths inside the block
set_false_path -from [all_inputs -no_clocks]
set_false_path -to [all_outputs]
foreach corner $::env(CORNERS) {
  to_file inter_$corner.rpt {
    slack_figures $corner
    path_table $corner setup
    unit_pairs $corner
  }
}

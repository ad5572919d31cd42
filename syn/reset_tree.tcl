source $::env(SCRIPTS_DIR)/util.tcl
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)

set side 1190
if { [env_var_exists_and_non_empty SQ_RESET_TREE_SIDE] } {
  set side $::env(SQ_RESET_TREE_SIDE)
}
if { ![string is double -strict $side] || $side < 100 } {
  error "side of $side um is not a die side"
}
set flop DFFHQNx1_ASAP7_75t_R
set cluster 16

# netlist
set db [ord::get_db]
set block [odb::dbBlock_create [odb::dbChip_create $db [$db getTech]] reset_tree]
foreach name {i_clk i_rst_n} {
  set net [odb::dbNet_create $block $name]
  [odb::dbBTerm_create $net $name] setIoType INPUT
}
[$block findNet i_clk] setSigType CLOCK
set master [$db findMaster $flop]
if { $master eq "NULL" } {
  error "no master for $flop"
}
# sink clusters
set margin 2.0
set far [expr {$side - $margin}]
set points [dict create \
  east [list $far $margin -1 1] \
  north [list $margin $far 1 -1] \
  north_east [list $far $far -1 -1] \
  centre [list [expr {$side / 2.0}] [expr {$side / 2.0}] 1 1]]
set sinks {}
dict for {point place} $points {
  lassign $place x y x_step y_step
  for {set i 0} {$i < $cluster} {incr i} {
    set inst [odb::dbInst_create $block $master ${point}_$i]
    [$inst findITerm D] connect [$block findNet i_rst_n]
    [$inst findITerm CLK] connect [$block findNet i_clk]
    set inst_x [expr {$x + $x_step * 1.5 * ($i % 4)}]
    set inst_y [expr {$y + $y_step * 0.3 * ($i / 4)}]
    $inst setLocation [ord::microns_to_dbu $inst_x] [ord::microns_to_dbu $inst_y]
    $inst setPlacementStatus PLACED
    lappend sinks ${point}_$i
  }
}
ord::design_created

# floorplan
initialize_floorplan -die_area [list 0 0 $side $side] -core_area [list 0 0 $side $side] \
  -site $::env(PLACE_SITE)
source $::env(MAKE_TRACKS)
place_pin -pin_name i_rst_n -layer $::env(IO_PLACER_H) -location {0 0} -pin_size {0.1 0.1}
place_pin -pin_name i_clk -layer $::env(IO_PLACER_H) -location {0 2} -pin_size {0.1 0.1}

# The legalizer keeps one entry per site of the core, over 3 GB at 1,190 um, so the cells are
# legalized in windows of rows that cover only the tiles holding them.
proc legalize { block } {
  set site [[lindex [$block getRows] 0] getSite]
  set site_width [$site getWidth]
  set row_height [$site getHeight]
  set core [$block getCoreArea]
  set site_count [expr {[$core xMax] / $site_width}]
  set row_count [expr {[$core yMax] / $row_height}]
  set sites_per_tile 500
  set rows_per_tile 100
  set columns [expr {max(1, $site_count / $sites_per_tile)}]
  set tile_rows [expr {max(1, $row_count / $rows_per_tile)}]

  # the last column and row of tiles take the remainder of the core
  set tiles [dict create]
  foreach inst [$block getInsts] {
    if { [$inst getPlacementStatus] eq "PLACED" } {
      lassign [$inst getLocation] x y
      set column [expr {min($x / ($sites_per_tile * $site_width), $columns - 1)}]
      set tile_row [expr {min($y / ($rows_per_tile * $row_height), $tile_rows - 1)}]
      dict lappend tiles "$column $tile_row" $inst
      $inst setPlacementStatus FIRM
    }
  }

  dict for {tile insts} $tiles {
    lassign $tile column tile_row
    foreach old [$block getRows] {
      odb::dbRow_destroy $old
    }
    set first_site [expr {$column * $sites_per_tile}]
    set end_site [expr {$column == $columns - 1 ? $site_count : $first_site + $sites_per_tile}]
    set first_row [expr {$tile_row * $rows_per_tile}]
    set end_row [expr {$tile_row == $tile_rows - 1 ? $row_count : $first_row + $rows_per_tile}]
    for {set index $first_row} {$index < $end_row} {incr index} {
      odb::dbRow_create $block row_$index $site [expr {$first_site * $site_width}] \
        [expr {$index * $row_height}] [expr {$index % 2 ? "MX" : "R0"}] HORIZONTAL \
        [expr {$end_site - $first_site}] $site_width
    }
    $block setCoreArea [odb::new_Rect [expr {$first_site * $site_width}] \
      [expr {$first_row * $row_height}] [expr {$end_site * $site_width}] \
      [expr {$end_row * $row_height}]]
    foreach inst $insts {
      $inst setPlacementStatus PLACED
    }
    detailed_placement
    foreach inst $insts {
      $inst setPlacementStatus FIRM
    }
  }
  $block setCoreArea $core
}

# sinks, fixed
legalize $block

# constraints
source $::env(SET_RC_TCL)
create_clock -name i_clk -period 2712.7 [get_ports i_clk]
set_input_delay 0 -clock i_clk [get_ports i_rst_n]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports i_rst_n]

# buffering
estimate_parasitics -placement
set_dont_use $::env(DONT_USE_CELLS)
# The project's list allows the hold buffers for hold repair, and they must not build the tree.
set_dont_use HB*
repair_design_helper

# every buffer placed
foreach inst [$block getInsts] {
  if { [$inst getPlacementStatus] eq "FIRM" } {
    continue
  }
  if { [$inst getPlacementStatus] ne "PLACED" } {
    error "[$inst getName] is not placed"
  }
}
legalize $block
estimate_parasitics -placement

# buffers in the fanout of the port
set buffers [dict create]
set buffer_count 0
set nets [list [$block findNet i_rst_n]]
while { [llength $nets] > 0 } {
  set nets [lassign $nets net]
  foreach iterm [$net getITerms] {
    set inst [$iterm getInst]
    set name [[$inst getMaster] getName]
    if { $name eq $flop || ![$iterm isInputSignal] } {
      continue
    }
    dict incr buffers $name
    incr buffer_count
    foreach output [$inst getITerms] {
      if { [$output isOutputSignal] && [$output getNet] ne "NULL" } {
        lappend nets [$output getNet]
      }
    }
  }
}
if { $buffer_count == 0 } {
  error "the reset net is not buffered"
}
if { $buffer_count + [llength $sinks] != [llength [$block getInsts]] } {
  error "cells outside the reset tree"
}

# slew at a pin, the larger of rise and fall
proc pin_slew { pin corner } {
  sta::redirect_string_begin
  report_slews -corner $corner -digits 1 $pin
  set text [sta::redirect_string_end]
  if { ![regexp {\^ \S+:(\S+) v \S+:(\S+)} $text -> rise fall]
       || ![string is double -strict $rise] || ![string is double -strict $fall] } {
    error "no slew at $pin in '$text'"
  }
  return [expr {max($rise, $fall)}]
}

# report
set lines {}
foreach corner $::env(CORNERS) {
  set arrivals [dict create]
  foreach path_delay {max min} {
    foreach end [find_timing_paths -to [get_pins */D] -corner $corner -path_delay $path_delay \
                   -group_path_count [expr {2 * [llength $sinks]}] -endpoint_path_count 1] {
      set pin [get_full_name [$end pin]]
      set arrival [sta::time_sta_ui [$end data_arrival_time]]
      if { ![string is double -strict $arrival] } {
        error "no arrival at $pin"
      }
      dict set arrivals $pin $path_delay $arrival
    }
  }

  set worst_arrival -1
  set earliest_arrival -1
  set worst_slew -1
  set sink_lines {}
  foreach sink $sinks {
    set pin $sink/D
    if { ![dict exists $arrivals $pin max] || ![dict exists $arrivals $pin min] } {
      error "no arrival at $pin at $corner"
    }
    set arrival [dict get $arrivals $pin max]
    set slew [pin_slew $pin $corner]
    if { $arrival > $worst_arrival } {
      set worst_arrival $arrival
      set worst_sink $pin
    }
    if { $earliest_arrival < 0 || [dict get $arrivals $pin min] < $earliest_arrival } {
      set earliest_arrival [dict get $arrivals $pin min]
    }
    if { $slew > $worst_slew } {
      set worst_slew $slew
      set worst_slew_sink $pin
    }
    lappend sink_lines [format "sink %s arrival_ps %.1f slew_ps %.1f" $pin $arrival $slew]
  }

  lappend lines "corner $corner" "side_um $side" "sinks [llength $sinks]"
  lappend lines [format "worst_arrival_ps %.1f" $worst_arrival] "worst_sink $worst_sink"
  lappend lines [format "earliest_arrival_ps %.1f" $earliest_arrival]
  lappend lines [format "worst_slew_ps %.1f" $worst_slew] "worst_slew_sink $worst_slew_sink"
  lappend lines "buffers $buffer_count"
  dict for {name count} $buffers {
    lappend lines "buffer_cell $name $count"
  }
  lappend lines {*}$sink_lines ""
}

set report [join $lines \n]
puts $report
if { [env_var_exists_and_non_empty SQ_RESET_TREE_REPORT] } {
  set channel [open $::env(SQ_RESET_TREE_REPORT) w]
  puts -nonewline $channel $report
  close $channel
}

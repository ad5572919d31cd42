set clk_period 2712.7
set in_max [expr {0.30 * $clk_period}]
set in_min 40.0
set out_max [expr {0.30 * $clk_period}]
set out_min 0.0

# clock insertion delay of a corner, from SQ_INSERTION_WC or SQ_INSERTION_BC, default 0
proc sq_insertion { corner } {
  if { [info exists ::env(SQ_INSERTION_$corner)] && $::env(SQ_INSERTION_$corner) ne "" } {
    return [expr {double($::env(SQ_INSERTION_$corner))}]
  }
  return 0.0
}

# The registers beyond the ports are clocked at the insertion delay of the block's own sinks, which
# is added to the input delays and taken off the output delays. Latency on a virtual clock would be
# dropped once clocks are propagated. The routed timing reads this file once per corner with
# sq_corner set. The flow holds both corners in one mode, so there the maximum delays take the WC
# figure and the minimum delays the BC figure, which keeps the hold repair at the inputs from seeing
# the data later than the fast corner launches it.
if { [info exists sq_corner] } {
  set input_max_shift [sq_insertion $sq_corner]
  set input_min_shift $input_max_shift
  set output_max_shift $input_max_shift
  set output_min_shift $input_max_shift
} else {
  set input_max_shift [sq_insertion WC]
  set input_min_shift [sq_insertion BC]
  set output_max_shift [sq_insertion WC]
  set output_min_shift [sq_insertion BC]
}

create_clock -name i_clk -period $clk_period [get_ports i_clk]

# i_rst_n is synchronous and is timed like every other input
set data_inputs [all_inputs -no_clocks]

set_input_delay -max [expr {$in_max + $input_max_shift}] -clock i_clk $data_inputs
set_input_delay -min [expr {$in_min + $input_min_shift}] -clock i_clk $data_inputs
set_output_delay -max [expr {$out_max - $output_max_shift}] -clock i_clk [all_outputs]
set_output_delay -min [expr {$out_min - $output_min_shift}] -clock i_clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

set clk_period 2712.7
set in_max [expr {0.30 * $clk_period}]
set in_min 40.0
set out_max [expr {0.30 * $clk_period}]
set out_min 0.0

create_clock -name i_clk -period $clk_period [get_ports i_clk]

# i_rst_n is synchronous and is timed like every other input
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $in_max -clock i_clk $data_inputs
set_input_delay -min $in_min -clock i_clk $data_inputs
set_output_delay -max $out_max -clock i_clk [all_outputs]
set_output_delay -min $out_min -clock i_clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

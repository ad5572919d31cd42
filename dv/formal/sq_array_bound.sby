[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL sq_pkg.sv sq_array_pkg.sv sq_array.sv sq_array_cell.sv sq_array_coef.sv sq_array_delay.sv sq_array_drain.sv sq_array_quad.sv sq_array_seq.sv sq_array_stage.sv sq_array_bound_prove.sv --top sq_array_bound_prove
prep -flatten -top sq_array_bound_prove

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_array_pkg.sv
../../rtl/sq_array.sv
../../rtl/sq_array_cell.sv
../../rtl/sq_array_coef.sv
../../rtl/sq_array_delay.sv
../../rtl/sq_array_drain.sv
../../rtl/sq_array_quad.sv
../../rtl/sq_array_seq.sv
../../rtl/sq_array_stage.sv
sq_array_bound_prove.sv

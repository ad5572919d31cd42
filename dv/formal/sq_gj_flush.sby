[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS sq_pkg.sv sq_gj_pkg.sv sq_gj_rr.sv sq_gj_pipe.sv sq_gj_rdout.sv sq_gj.sv sq_gj_slot.sv sq_gj_stubs.sv sq_gj_flush_prove.sv --top sq_gj_flush_prove
prep -flatten -top sq_gj_flush_prove
setundef -undriven -anyseq

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_gj_pkg.sv
../../rtl/sq_gj_rr.sv
../../rtl/sq_gj_pipe.sv
../../rtl/sq_gj_rdout.sv
../../rtl/sq_gj.sv
../../rtl/sq_gj_slot.sv
sq_gj_stubs.sv
sq_gj_flush_prove.sv

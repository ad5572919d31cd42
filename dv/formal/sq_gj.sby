[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL sq_pkg.sv sq_gj_pkg.sv sq_gj_rr.sv sq_gj_pipe.sv sq_gj_rdout.sv sq_gj.sv sq_gj_slot_abs.sv sq_gj_stubs.sv sq_gj_prove.sv --top sq_gj_prove
prep -flatten -top sq_gj_prove
setundef -undriven -anyseq

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_gj_pkg.sv
../../rtl/sq_gj_rr.sv
../../rtl/sq_gj_pipe.sv
../../rtl/sq_gj_rdout.sv
../../rtl/sq_gj.sv
sq_gj_slot_abs.sv
sq_gj_stubs.sv
sq_gj_prove.sv

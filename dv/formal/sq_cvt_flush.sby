[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS sq_pkg.sv sq_fifo.sv sq_cvt_load.sv sq_cvt_coef.sv sq_cvt.sv sq_cvt_stubs.sv sq_formal_term.sv sq_cvt_flush_prove.sv --top sq_cvt_flush_prove
prep -flatten -top sq_cvt_flush_prove
setundef -undriven -anyseq

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_fifo.sv
../../rtl/sq_cvt_load.sv
../../rtl/sq_cvt_coef.sv
../../rtl/sq_cvt.sv
sq_cvt_stubs.sv
sq_formal_term.sv
sq_cvt_flush_prove.sv

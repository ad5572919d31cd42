[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS sq_pkg.sv sq_fifo.sv sq_post_factor.sv sq_post_scale.sv sq_post_round.sv sq_post_pack.sv sq_post_record.sv sq_post.sv sq_cvt_stubs.sv sq_post_stubs.sv sq_formal_term.sv sq_post_flush_prove.sv --top sq_post_flush_prove
prep -flatten -top sq_post_flush_prove
setundef -undriven -anyseq

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_fifo.sv
../../rtl/sq_post_factor.sv
../../rtl/sq_post_scale.sv
../../rtl/sq_post_round.sv
../../rtl/sq_post_pack.sv
../../rtl/sq_post_record.sv
../../rtl/sq_post.sv
sq_cvt_stubs.sv
sq_post_stubs.sv
sq_formal_term.sv
sq_post_flush_prove.sv

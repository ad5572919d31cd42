[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS sq_pkg.sv sq_sched.sv sq_formal_term.sv sq_sched_fetch_flush_prove.sv --top sq_sched_fetch_flush_prove -G D=4
prep -flatten -top sq_sched_fetch_flush_prove

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_sched.sv
sq_formal_term.sv
sq_sched_fetch_flush_prove.sv

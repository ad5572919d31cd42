[tasks]
d4
d16

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
d4: read_slang -D SYNTHESIS sq_pkg.sv sq_sched.sv sq_formal_term.sv sq_sched_flush_prove.sv --top sq_sched_flush_prove -G D=4 -G ACCEPT_MAX=1050 -G IDLE_MAX=2118
d16: read_slang -D SYNTHESIS sq_pkg.sv sq_sched.sv sq_formal_term.sv sq_sched_flush_prove.sv --top sq_sched_flush_prove -G D=16 -G ACCEPT_MAX=90 -G IDLE_MAX=198
prep -flatten -top sq_sched_flush_prove

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_sched.sv
sq_formal_term.sv
sq_sched_flush_prove.sv

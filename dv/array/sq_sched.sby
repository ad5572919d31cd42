[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL sq_pkg.sv sq_array_pkg.sv sq_sched.sv sq_array_seq.sv sq_array_delay.sv sq_sched_prove.sv --top sq_sched_prove
prep -flatten -top sq_sched_prove

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_array_pkg.sv
../../rtl/sq_sched.sv
../../rtl/sq_array_seq.sv
../../rtl/sq_array_delay.sv
sq_sched_prove.sv

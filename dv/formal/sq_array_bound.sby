[tasks]
d4
d16

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
d4: read_slang -D SYNTHESIS -D FORMAL sq_pkg.sv sq_array_pkg.sv sq_array.sv sq_array_delay.sv sq_array_drain.sv sq_array_seq.sv sq_array_stubs.sv sq_array_bound_prove.sv --top sq_array_bound_prove -G D=4 -G ACCEPT_MAX=1050 -G IDLE_MAX=2118
d16: read_slang -D SYNTHESIS -D FORMAL sq_pkg.sv sq_array_pkg.sv sq_array.sv sq_array_delay.sv sq_array_drain.sv sq_array_seq.sv sq_array_stubs.sv sq_array_bound_prove.sv --top sq_array_bound_prove -G D=16 -G ACCEPT_MAX=90 -G IDLE_MAX=198
prep -flatten -top sq_array_bound_prove
setundef -undriven -anyseq

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_array_pkg.sv
../../rtl/sq_array.sv
../../rtl/sq_array_delay.sv
../../rtl/sq_array_drain.sv
../../rtl/sq_array_seq.sv
sq_array_stubs.sv
sq_array_bound_prove.sv

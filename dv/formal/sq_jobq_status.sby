[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL sq_pkg.sv sq_jobq_axi.sv sq_jobq_stubs.sv sq_jobq.sv sq_jobq_status_prove.sv --top sq_jobq_status_prove
prep -flatten -top sq_jobq_status_prove
setundef -undriven -anyseq

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_jobq_axi.sv
../../rtl/sq_jobq.sv
sq_jobq_stubs.sv
sq_jobq_status_prove.sv

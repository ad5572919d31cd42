[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL sq_pkg.sv sq_jobq_cost.sv sq_jobq_cost_prove.sv --top sq_jobq_cost_prove
prep -top sq_jobq_cost_prove

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_jobq_cost.sv
sq_jobq_cost_prove.sv

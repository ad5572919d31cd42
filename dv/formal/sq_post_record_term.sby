[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL sq_pkg.sv sq_post_record.sv sq_post_record_term_prove.sv --top sq_post_record_term_prove
prep -flatten -top sq_post_record_term_prove

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_post_record.sv
sq_post_record_term_prove.sv

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL sq_pkg.sv sq_post_record.sv sq_post_record_prove.sv --top sq_post_record_prove
prep -flatten -top sq_post_record_prove

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_post_record.sv
sq_post_record_prove.sv

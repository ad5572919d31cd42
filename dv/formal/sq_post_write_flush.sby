[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL sq_pkg.sv sq_ram_1r1w.sv sq_fifo.sv sq_post_pack.sv sq_post_record.sv sq_formal_term.sv sq_post_write_flush_prove.sv --top sq_post_write_flush_prove -G BEAT_DEPTH=8
prep -flatten -top sq_post_write_flush_prove
memory_map
opt_clean

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_ram_1r1w.sv
../../rtl/sq_fifo.sv
../../rtl/sq_post_pack.sv
../../rtl/sq_post_record.sv
sq_formal_term.sv
sq_post_write_flush_prove.sv

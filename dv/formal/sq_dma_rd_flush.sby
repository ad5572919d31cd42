[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS sq_pkg.sv sq_ram_1r1w.sv sq_dma_rd.sv sq_formal_term.sv sq_dma_rd_flush_prove.sv --top sq_dma_rd_flush_prove -G TAGS=4
prep -flatten -top sq_dma_rd_flush_prove

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_ram_1r1w.sv
../../rtl/sq_dma_rd.sv
sq_formal_term.sv
sq_dma_rd_flush_prove.sv

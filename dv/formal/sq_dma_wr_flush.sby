[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS sq_pkg.sv sq_ram_1r1w.sv sq_fifo.sv sq_dma_wr.sv sq_dma_wr_port.sv sq_formal_term.sv sq_dma_wr_flush_prove.sv --top sq_dma_wr_flush_prove -G TAGS=2 -G GROUP_ENTRIES=2 -G ROUTE_DEPTH=2 -G W_DEPTH=16
prep -flatten -top sq_dma_wr_flush_prove

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_ram_1r1w.sv
../../rtl/sq_fifo.sv
../../rtl/sq_dma_wr.sv
../../rtl/sq_dma_wr_port.sv
sq_formal_term.sv
sq_dma_wr_flush_prove.sv

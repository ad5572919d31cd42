[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS sq_pkg.sv sq_dma_fetch_tab.sv sq_dma_gather.sv sq_dma.sv sq_dma_stubs.sv sq_formal_term.sv sq_dma_fetch_flush_prove.sv --top sq_dma_fetch_flush_prove -G CHAN_N=8 -G SMP_N=8 -G TAGS=4
hierarchy -top sq_dma_fetch_flush_prove
proc
flatten
setundef -undriven -anyseq
prep -top sq_dma_fetch_flush_prove

[files]
../../rtl/sq_pkg.sv
../../rtl/sq_dma_fetch_tab.sv
../../rtl/sq_dma_gather.sv
../../rtl/sq_dma.sv
sq_dma_stubs.sv
sq_formal_term.sv
sq_dma_fetch_flush_prove.sv

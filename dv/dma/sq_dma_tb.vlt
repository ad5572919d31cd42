`verilator_config

// the bus models and checkers update their own bookkeeping at once inside clocked processes
lint_off -rule BLKSEQ -file "*dv/dma/sq_dma_tb*.sv"

// the scheduler and the completion checker share the fetch list and the sample ring count
lint_off -rule MULTIDRIVENPROC -file "*dv/dma/sq_dma_tb.sv"

`verilator_config
// FIFO occupancy and ready outputs that a queue does not need are left open
lint_off -rule PINCONNECTEMPTY -file "*/gn_dma*.sv"
// disable iff in the tracker proof harness samples the reset, its flops use it only asynchronously
lint_off -rule SYNCASYNCNET -file "*/gn_dma_track_fv.sv"

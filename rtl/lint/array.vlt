`verilator_config

// the shared package carries constants that the array does not use
lint_off -rule UNUSEDPARAM -file "*rtl/gn_pkg.sv"

// the bottom PE row forwards weights and controls that have no consumer
lint_off -rule UNUSEDSIGNAL -file "*rtl/gn_array_grid.sv" -match "*Bits of signal are not used: '*_out'*"

// disable iff of a multi-cycle property counts as a synchronous use of rst_ni
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

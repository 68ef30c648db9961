`verilator_config
// the shared package declares constants for every unit, not only these
lint_off -rule UNUSEDPARAM -file "*/gn_pkg.sv"
// disable iff in the assertions samples the reset, the logic uses it only asynchronously
lint_off -rule SYNCASYNCNET -file "*/gn_fifo.sv"
lint_off -rule SYNCASYNCNET -file "*/gn_rst_s*.sv"
lint_off -rule SYNCASYNCNET -file "*/gn_wfifo.sv"
lint_off -rule SYNCASYNCNET -file "*/gn_bankbuf.sv"

`verilator_config
// disable iff in the assertions samples the reset, and gn_ctl gates its ready outputs with it
lint_off -rule SYNCASYNCNET -file "*/gn_ctl.sv" -match "*rst_ni*"
// the unit file lists each name the shared package and FIFO, so the top list reads them twice
lint_off -rule MODDUP -file "*/gn_pkg.sv"
lint_off -rule MODDUP -file "*/gn_fifo.sv"

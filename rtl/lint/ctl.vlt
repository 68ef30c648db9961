`verilator_config
// disable iff in the assertions samples the reset, and gn_ctl gates its ready outputs with it
lint_off -rule SYNCASYNCNET -file "*/gn_ctl.sv" -match "*rst_n*"
// the unit file lists each name the shared package and FIFO, so the top list reads them twice
lint_off -rule MODDUP -file "*/gn_pkg.sv"
lint_off -rule MODDUP -file "*/gn_fifo.sv"
// A collective is pushed only when every queue has room, so its valid follows the PU's ready. gn_pu
// takes ready from its queue count alone, and the loop exists only through the hierarchical tile stub.
lint_off -rule UNOPTFLAT -file "*/gn_dist.sv" -match "*u_dist.commit*"

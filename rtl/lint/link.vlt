`verilator_config
// the shared package declares constants for every unit, not only the router
lint_off -rule UNUSEDPARAM -file "*/gn_pkg.sv"
// the assertions sample the reset, the logic uses it only asynchronously
lint_off -rule SYNCASYNCNET -file "*/gn_link*.sv" -match "*'rst_ni'*"

`verilator_config
// each package declares constants for every unit, so a top that uses part of the design leaves some unread
lint_off -rule UNUSEDPARAM -file "*/gn_*pkg.sv"

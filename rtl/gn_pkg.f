rtl/gn_pkg.sv

-f rtl/gn_pkg.f
rtl/gn_pe.sv
rtl/gn_array_skew.sv
rtl/gn_array_grid.sv
rtl/gn_array_combiner.sv
rtl/gn_array.sv

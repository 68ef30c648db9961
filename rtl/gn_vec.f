-f rtl/gn_pkg.f
rtl/gn_vec_pkg.sv
rtl/gn_vec_fix2f.sv
rtl/gn_vec_fmul.sv
rtl/gn_vec_fma.sv
rtl/gn_vec_cvt.sv
rtl/gn_vec_lane.sv
rtl/gn_vec_topk.sv
rtl/gn_vec.sv

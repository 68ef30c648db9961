-f rtl/gn_pkg.f
rtl/gn_vec_pkg.sv
rtl/gn_vec_tab_pkg.sv
rtl/gn_vec_fix2f.sv
rtl/gn_vec_fmul.sv
rtl/gn_vec_wmul.sv
rtl/gn_vec_fma.sv
rtl/gn_vec_dot2.sv
rtl/gn_vec_cvt.sv
rtl/gn_vec_fadd.sv
rtl/gn_vec_delay.sv
rtl/gn_vec_ldexp.sv
rtl/gn_vec_sfu_poly.sv
rtl/gn_vec_sfu.sv
rtl/gn_vec_rsqrt.sv
rtl/gn_vec_lane.sv
rtl/gn_vec_topk.sv
rtl/gn_vec.sv

rtl/gn_cmd_pkg.sv
rtl/gn_ring.sv
rtl/gn_cmd_vec.sv
rtl/gn_cmd_policy.sv
rtl/gn_cmd_moe.sv
rtl/gn_cmd_attn.sv
rtl/gn_cmd_fetch.sv
rtl/gn_cmd_sem.sv
rtl/gn_cmd_retire.sv
rtl/gn_cmd_coll.sv
rtl/gn_cmd_eng.sv
rtl/gn_cmd.sv
rtl/gn_dist_link.sv
rtl/gn_dist.sv
rtl/gn_regs.sv
rtl/gn_errlog.sv
rtl/gn_irq.sv
rtl/gn_perf.sv
rtl/gn_ctl.sv

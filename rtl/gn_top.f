rtl/gn_pkg.sv
rtl/gn_sram_1rw.sv
rtl/gn_secded_enc.sv
rtl/gn_secded_dec.sv
rtl/gn_fifo.sv
rtl/gn_rst_sync.sv
rtl/gn_rst_stage.sv
rtl/gn_wfifo.sv
rtl/gn_bankbuf.sv
rtl/gn_abuf.sv
rtl/gn_accbuf.sv
rtl/gn_pe.sv
rtl/gn_array_skew.sv
rtl/gn_array_grid.sv
rtl/gn_array_combiner.sv
rtl/gn_array.sv
rtl/gn_pu_array.sv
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
rtl/gn_dma_pkg.sv
rtl/gn_dma_rd_track.sv
rtl/gn_dma_agen.sv
rtl/gn_dma_rd_port.sv
rtl/gn_dma_wr.sv
rtl/gn_dma_coll_walk.sv
rtl/gn_dma_coll.sv
rtl/gn_dma.sv
rtl/gn_seq_pkg.sv
rtl/gn_seq_walk.sv
rtl/gn_seq_feed.sv
rtl/gn_seq_collect.sv
rtl/gn_seq_epi.sv
rtl/gn_seq_ctl.sv
rtl/gn_seq_attn_desc.sv
rtl/gn_seq_attn_tile.sv
rtl/gn_seq.sv
rtl/gn_pu_coll_walk.sv
rtl/gn_pu_coll_wr.sv
rtl/gn_pu_coll_slot.sv
rtl/gn_pu_coll.sv
rtl/gn_pu_vec_pkg.sv
rtl/gn_pu_vec_act.sv
rtl/gn_pu_vec_rsp.sv
rtl/gn_pu_vec_out.sv
rtl/gn_pu_vec_rot.sv
rtl/gn_pu_vec_pass.sv
rtl/gn_pu_vec_row_pkg.sv
rtl/gn_pu_vec_row_acc.sv
rtl/gn_pu_vec_row_level.sv
rtl/gn_pu_vec_row_tree.sv
rtl/gn_pu_vec_row_soft.sv
rtl/gn_pu_vec_row_norm.sv
rtl/gn_pu_vec_row.sv
rtl/gn_pu_vec_attn_pkg.sv
rtl/gn_pu_vec_attn_max.sv
rtl/gn_pu_vec_attn_p.sv
rtl/gn_pu_vec_attn_pword.sv
rtl/gn_pu_vec_attn_state.sv
rtl/gn_pu_vec_attn_comb.sv
rtl/gn_pu_vec_attn_out.sv
rtl/gn_pu_vec_attn.sv
rtl/gn_pu_vec.sv
rtl/gn_pu_gather.sv
rtl/gn_pu.sv
rtl/gn_link_credit.sv
rtl/gn_link_inbuf.sv
rtl/gn_link_stage.sv
rtl/gn_link.sv
rtl/gn_link_repeater.sv
rtl/gn_thermal.sv
rtl/gn_pu_tile.sv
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
rtl/gn_top.sv

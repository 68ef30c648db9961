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
rtl/gn_pu_array.sv
rtl/gn_pu.sv

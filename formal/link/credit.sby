# ============================================================================
# credit.sby : k-induction proof of link credit conservation
# ============================================================================

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS gn_pkg.sv gn_fifo.sv gn_link_credit.sv gn_link_inbuf.sv gn_link_stage.sv gn_link.sv gn_link_repeater.sv gn_link_pair_fv_pkg.sv gn_link_pair_fv.sv --top gn_link_pair_fv
prep -top gn_link_pair_fv

[files]
../../rtl/gn_pkg.sv
../../rtl/gn_fifo.sv
../../rtl/gn_link_credit.sv
../../rtl/gn_link_inbuf.sv
../../rtl/gn_link_stage.sv
../../rtl/gn_link.sv
../../rtl/gn_link_repeater.sv
gn_link_pair_fv_pkg.sv
gn_link_pair_fv.sv

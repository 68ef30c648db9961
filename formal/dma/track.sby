# ============================================================================
# track.sby : unbounded proof of the DMA read tracker
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL gn_pkg.sv gn_dma_pkg.sv gn_dma_rd_track.sv gn_dma_track_fv.sv --top gn_dma_track_fv
prep -top gn_dma_track_fv

[files]
../../rtl/gn_pkg.sv
../../rtl/gn_dma_pkg.sv
../../rtl/gn_dma_rd_track.sv
gn_dma_track_fv.sv

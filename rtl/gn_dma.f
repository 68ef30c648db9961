-f rtl/gn_pkg.f
rtl/gn_fifo.sv
rtl/gn_dma_pkg.sv
rtl/gn_dma_rd_track.sv
rtl/gn_dma_agen.sv
rtl/gn_dma_rd_port.sv
rtl/gn_dma_wr.sv
rtl/gn_dma_coll_walk.sv
rtl/gn_dma_coll.sv
rtl/gn_dma.sv

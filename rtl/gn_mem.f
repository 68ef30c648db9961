-f rtl/gn_pkg.f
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

-f rtl/gn_pkg.f
rtl/gn_fifo.sv
rtl/gn_link_credit.sv
rtl/gn_link_inbuf.sv
rtl/gn_link_stage.sv
rtl/gn_link.sv
rtl/gn_link_repeater.sv

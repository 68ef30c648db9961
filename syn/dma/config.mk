# ============================================================================
# config.mk : stream DMA of one PU on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_dma
export DESIGN_NICKNAME      = gn_dma

export SYNTH_MEMORY_MAX_BITS = 8192

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = agen=^u_agen[./] \
                              rd_port=u_rd_port[./] \
                              coll=^u_coll[./] \
                              wr=^u_wr[./] \
                              dma=.

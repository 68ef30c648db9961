# ============================================================================
# config.mk : full-size gn_pu on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu
export DESIGN_NICKNAME      = gn_pu

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = pe=u_pe[./] \
                              array=^u_array[./] \
                              vec_lane=^u_vec[./].*u_lane[./] \
                              vec=^u_vec[./] \
                              wfifo=^u_wfifo[./] \
                              abuf=^u_abuf[./] \
                              accbuf=^u_accbuf[./] \
                              dma=^u_dma[./] \
                              seq=^u_seq[./] \
                              pu=.

# ============================================================================
# config.mk : link router of one PU on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_link
export DESIGN_NICKNAME      = gn_link

# The input buffers are flop FIFOs of 8 flits.
export SYNTH_MEMORY_MAX_BITS = 8192

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = inbuf=u_inbuf \
                              credit=u_credit \
                              stage=u_stage \
                              link=.

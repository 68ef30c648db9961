# ============================================================================
# config.mk : sequencer of one PU on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_seq
export DESIGN_NICKNAME      = gn_seq

# The epilogue keeps a 6,144-bit accumulator data FIFO in flops.
export SYNTH_MEMORY_MAX_BITS = 8192

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = ctl=^u_ctl[./] \
                              feed=^u_feed[./] \
                              collect=^u_collect[./] \
                              epi=^u_epi[./] \
                              seq=.

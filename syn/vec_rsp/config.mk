# ============================================================================
# config.mk : one VECTOR read stream on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_vec_rsp
export DESIGN_NICKNAME      = gn_pu_vec_rsp

# The response FIFO of 8 windows stays in flops.
export SYNTH_MEMORY_MAX_BITS = 8192

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = rsp=.

# ============================================================================
# config.mk : one gn_vec_fmul on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_vec_fmul
export DESIGN_NICKNAME      = gn_vec_fmul

# units reported by syn/sta.tcl
export GN_STA_UNITS         = fmul=.

# ============================================================================
# config.mk : one gn_vec_fadd on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_vec_fadd
export DESIGN_NICKNAME      = gn_vec_fadd

# units reported by syn/sta.tcl
export GN_STA_UNITS         = fadd=.

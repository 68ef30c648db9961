# ============================================================================
# config.mk : VECTOR write pieces on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_vec_out
export DESIGN_NICKNAME      = gn_pu_vec_out

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = out=.

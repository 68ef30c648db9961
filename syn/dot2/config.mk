# ============================================================================
# config.mk : one gn_vec_dot2 on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_vec_dot2
export DESIGN_NICKNAME      = gn_vec_dot2

# units reported by syn/sta.tcl
export GN_STA_UNITS         = vec_dot=.

# ============================================================================
# config.mk : one gn_vec_lane on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_vec_lane
export DESIGN_NICKNAME      = gn_vec_lane

# units reported by syn/sta.tcl
export GN_STA_UNITS         = vec_lane=.

# ============================================================================
# config.mk : one gn_vec_sfu on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_vec_sfu
export DESIGN_NICKNAME      = gn_vec_sfu

# units reported by syn/sta.tcl
export GN_STA_UNITS         = sfu=.

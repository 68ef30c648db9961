# ============================================================================
# config.mk : one gn_vec_rsqrt on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_vec_rsqrt
export DESIGN_NICKNAME      = gn_vec_rsqrt

# units reported by syn/sta.tcl
export GN_STA_UNITS         = rsqrt=.

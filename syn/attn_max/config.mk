# ============================================================================
# config.mk : one gn_pu_vec_attn_max on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_vec_attn_max
export DESIGN_NICKNAME      = gn_pu_vec_attn_max

# units reported by syn/sta.tcl
export GN_STA_UNITS         = max=.

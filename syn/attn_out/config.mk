# ============================================================================
# config.mk : one gn_pu_vec_attn_out on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_vec_attn_out
export DESIGN_NICKNAME      = gn_pu_vec_attn_out

# units reported by syn/sta.tcl
export GN_STA_UNITS         = out=.

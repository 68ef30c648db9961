# ============================================================================
# config.mk : one gn_pu_vec_attn_pword on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_vec_attn_pword
export DESIGN_NICKNAME      = gn_pu_vec_attn_pword

# units reported by syn/sta.tcl
export GN_STA_UNITS         = pword=.

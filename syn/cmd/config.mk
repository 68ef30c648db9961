# ============================================================================
# config.mk : command fetch and decode on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_cmd_fetch
export DESIGN_NICKNAME      = gn_cmd_fetch

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = policy=u_policy \
                              moe=u_moe \
                              vec=u_vec \
                              fetch=.

# ============================================================================
# config.mk : row engine sum tree on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_vec_row_tree
export DESIGN_NICKNAME      = gn_pu_vec_row_tree

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = level=^g_level \
                              tree=.

# units checked by syn/sta.tcl for paths from an input to an output
export GN_STA_PORT_UNITS    = g_level[0].u_level g_level[1].u_level g_level[2].u_level \
                              g_level[3].u_level g_level[4].u_level g_level[5].u_level \
                              g_level[6].u_level

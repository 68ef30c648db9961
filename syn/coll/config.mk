# ============================================================================
# config.mk : collective unit of one PU on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_coll
export DESIGN_NICKNAME      = gn_pu_coll

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = walk=u_walk \
                              wr=u_wr \
                              slot=u_slot \
                              coll=.

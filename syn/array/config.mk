# ============================================================================
# config.mk : full-size gn_array on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_array
export DESIGN_NICKNAME      = gn_array

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = pe=u_pe[./] \
                              array=.

# ============================================================================
# config.mk : full-size array on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_array
export DESIGN_NICKNAME      = gn_pu_array

# the 1,024 PEs are one timing model from syn/pe
export SYNTH_BLACKBOXES     = gn_pe
export GN_STA_MODELS        = $(abspath $(WORK_HOME)/../pe)/results/asap7/gn_pe/base/gn_pe.lib

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = pe=u_pe \
                              array=.

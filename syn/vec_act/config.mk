# ============================================================================
# config.mk : activation unit of one PU on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_vec_act
export DESIGN_NICKNAME      = gn_pu_vec_act

# the 16 special-function units are one timing model from syn/sfu
export SYNTH_BLACKBOXES     = gn_vec_sfu
export GN_STA_MODELS        = $(abspath $(WORK_HOME)/../sfu)/results/asap7/gn_vec_sfu/base/gn_vec_sfu.lib

# The context FIFOs and delay lines stay in flops.
export SYNTH_MEMORY_MAX_BITS = 131072

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = sfu=u_sfu \
                              lane=^g_lane \
                              out=^g_out \
                              act=.

# ============================================================================
# config.mk : activation unit of one PU on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_vec_act
export DESIGN_NICKNAME      = gn_pu_vec_act

# The 16 special-function units and the multipliers, fused multiply-adds and
# adders of the lanes are timing models from their own builds, because ABC
# maps every instance of them again.
SYN_BUILD_DIR              := $(abspath $(WORK_HOME)/..)
export SYNTH_BLACKBOXES     = gn_vec_sfu gn_vec_fmul gn_vec_fma gn_vec_fadd gn_vec_wmul
export GN_STA_MODELS        = \
  $(SYN_BUILD_DIR)/sfu/results/asap7/gn_vec_sfu/base/gn_vec_sfu.lib \
  $(SYN_BUILD_DIR)/fmul/results/asap7/gn_vec_fmul/base/gn_vec_fmul.lib \
  $(SYN_BUILD_DIR)/fma/results/asap7/gn_vec_fma/base/gn_vec_fma.lib \
  $(SYN_BUILD_DIR)/fadd/results/asap7/gn_vec_fadd/base/gn_vec_fadd.lib \
  $(SYN_BUILD_DIR)/wmul/results/asap7/gn_vec_wmul/base/gn_vec_wmul.lib

# The context FIFOs and delay lines stay in flops.
export SYNTH_MEMORY_MAX_BITS = 131072

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = sfu=u_sfu \
                              lane=^g_lane \
                              out=^g_out \
                              act=.

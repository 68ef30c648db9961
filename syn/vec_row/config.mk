# ============================================================================
# config.mk : row engine of one PU on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_vec_row
export DESIGN_NICKNAME      = gn_pu_vec_row

# A flat build of the row engine did not finish within the step limit, so the
# accumulators, the tree, the softmax step and RSQRT are timing models from
# their own builds.
SYN_BUILD_DIR              := $(abspath $(WORK_HOME)/..)
export SYNTH_BLACKBOXES     = gn_pu_vec_row_acc gn_pu_vec_row_tree gn_pu_vec_row_soft gn_vec_rsqrt
export GN_STA_MODELS        = \
  $(SYN_BUILD_DIR)/vec_row_acc/results/asap7/gn_pu_vec_row_acc/base/gn_pu_vec_row_acc.lib \
  $(SYN_BUILD_DIR)/vec_row_tree/results/asap7/gn_pu_vec_row_tree/base/gn_pu_vec_row_tree.lib \
  $(SYN_BUILD_DIR)/vec_row_soft/results/asap7/gn_pu_vec_row_soft/base/gn_pu_vec_row_soft.lib \
  $(SYN_BUILD_DIR)/rsqrt/results/asap7/gn_vec_rsqrt/base/gn_vec_rsqrt.lib

# The response FIFOs stay in flops.
export SYNTH_MEMORY_MAX_BITS = 32768

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = acc=^u_acc \
                              tree=^u_tree \
                              soft=^u_soft \
                              norm=^u_norm[./] \
                              rsp=^g_stream \
                              out=^u_out[./] \
                              row=.

# units checked by syn/sta.tcl for paths from an input to an output
export GN_STA_PORT_UNITS    = u_acc u_tree u_soft u_norm u_out

# ============================================================================
# config.mk : VECTOR unit of one PU on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_vec
export DESIGN_NICKNAME      = gn_pu_vec

# The rotary datapath, the activation unit and the row engine's accumulators,
# tree, softmax step and RSQRT are timing models from their own builds. The row engine
# itself has a type parameter, which a black box cannot take.
SYN_BUILD_DIR              := $(abspath $(WORK_HOME)/..)
export SYNTH_BLACKBOXES     = gn_pu_vec_rot gn_pu_vec_act gn_pu_vec_row_acc gn_pu_vec_row_tree \
                              gn_pu_vec_row_soft gn_vec_rsqrt
export GN_STA_MODELS        = \
  $(SYN_BUILD_DIR)/vec_rot/results/asap7/gn_pu_vec_rot/base/gn_pu_vec_rot.lib \
  $(SYN_BUILD_DIR)/vec_act/results/asap7/gn_pu_vec_act/base/gn_pu_vec_act.lib \
  $(SYN_BUILD_DIR)/vec_row_acc/results/asap7/gn_pu_vec_row_acc/base/gn_pu_vec_row_acc.lib \
  $(SYN_BUILD_DIR)/vec_row_tree/results/asap7/gn_pu_vec_row_tree/base/gn_pu_vec_row_tree.lib \
  $(SYN_BUILD_DIR)/vec_row_soft/results/asap7/gn_pu_vec_row_soft/base/gn_pu_vec_row_soft.lib \
  $(SYN_BUILD_DIR)/rsqrt/results/asap7/gn_vec_rsqrt/base/gn_vec_rsqrt.lib

# The read streams and the softmax group FIFO stay in flops.
export SYNTH_MEMORY_MAX_BITS = 32768

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = row=^u_row[./] \
                              rot=^u_pass[./]u_rot \
                              act=^u_pass[./]u_act \
                              out=^u_pass[./]u_out[./] \
                              rsp=^u_pass[./]g_stream \
                              pass=^u_pass[./] \
                              vec=.

# units checked by syn/sta.tcl for paths from an input to an output
export GN_STA_PORT_UNITS    = u_row u_pass/u_rot u_pass/u_act u_pass/u_out u_pass

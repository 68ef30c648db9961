# ============================================================================
# config.mk : VECTOR unit of one PU on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_vec
export DESIGN_NICKNAME      = gn_pu_vec

# The row engine, the rotary datapath and the activation unit are timing
# models from their own builds.
SYN_BUILD_DIR              := $(abspath $(WORK_HOME)/..)
export SYNTH_BLACKBOXES     = gn_pu_vec_row gn_pu_vec_rot gn_pu_vec_act
export GN_STA_MODELS        = $(SYN_BUILD_DIR)/vec_row/results/asap7/gn_pu_vec_row/base/gn_pu_vec_row.lib \
                              $(SYN_BUILD_DIR)/vec_rot/results/asap7/gn_pu_vec_rot/base/gn_pu_vec_rot.lib \
                              $(SYN_BUILD_DIR)/vec_act/results/asap7/gn_pu_vec_act/base/gn_pu_vec_act.lib

export SYNTH_MEMORY_MAX_BITS = 131072

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = row=^u_row[./] \
                              rot=^u_pass[./]u_rot[./] \
                              act=^u_pass[./]u_act[./] \
                              out=^u_pass[./]u_out[./] \
                              rsp=^u_pass[./]g_stream \
                              pass=^u_pass[./] \
                              vec=.

# units checked by syn/sta.tcl for paths from an input to an output
export GN_STA_PORT_UNITS    = u_row u_pass/u_rot u_pass/u_act u_pass/u_out u_pass

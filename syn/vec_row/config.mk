# ============================================================================
# config.mk : row engine of one PU on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_vec_row
export DESIGN_NICKNAME      = gn_pu_vec_row

# RSQRT of the scalar step is the timing model from syn/rsqrt.
export SYNTH_BLACKBOXES     = gn_vec_rsqrt
export GN_STA_MODELS        = $(abspath $(WORK_HOME)/../rsqrt)/results/asap7/gn_vec_rsqrt/base/gn_vec_rsqrt.lib

# The staging files and FIFOs stay in flops.
export SYNTH_MEMORY_MAX_BITS = 131072

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = acc=^u_acc[./] \
                              level=^u_tree[./]g_level \
                              tree=^u_tree[./] \
                              norm=^u_norm[./] \
                              soft=^u_soft[./] \
                              rsp=^g_stream \
                              out=^u_out[./] \
                              row=.

# units checked by syn/sta.tcl for paths from an input to an output
export GN_STA_PORT_UNITS    = u_acc u_tree u_norm u_soft u_out

# ============================================================================
# config.mk : row engine glue on ASAP7, sub-units left untimed
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

# The accumulators, the tree and the softmax step are black boxes without a
# model, so their pins are not timed. The build times the row engine's own
# logic before those builds have run. RSQRT is the model from syn/rsqrt.
export DESIGN_NAME          = gn_pu_vec_row
export DESIGN_NICKNAME      = gn_pu_vec_row
export SYNTH_BLACKBOXES     = gn_pu_vec_row_acc gn_pu_vec_row_tree gn_pu_vec_row_soft gn_vec_rsqrt
export GN_STA_MODELS        = $(abspath $(WORK_HOME)/../rsqrt)/results/asap7/gn_vec_rsqrt/base/gn_vec_rsqrt.lib

# The response FIFOs stay in flops.
export SYNTH_MEMORY_MAX_BITS = 32768

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = norm=^u_norm[./] \
                              rsp=^g_stream \
                              out=^u_out[./] \
                              row=.

# units checked by syn/sta.tcl for paths from an input to an output
export GN_STA_PORT_UNITS    = u_norm u_out

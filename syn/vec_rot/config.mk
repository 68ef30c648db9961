# ============================================================================
# config.mk : ROTARY datapath of one PU on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_vec_rot
export DESIGN_NICKNAME      = gn_pu_vec_rot

# The response FIFOs of 8 windows stay in flops.
export SYNTH_MEMORY_MAX_BITS = 8192

# The two-product units of the lanes are timing models from their own build.
export SYNTH_BLACKBOXES     = gn_vec_dot2
export GN_STA_MODELS        = $(abspath $(WORK_HOME)/../dot2)/results/asap7/gn_vec_dot2/base/gn_vec_dot2.lib

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = rsp=^g_port \
                              lane=^g_lane \
                              rot=.

# units checked by syn/sta.tcl for paths from an input to an output
export GN_STA_PORT_UNITS    = g_port[0].u_stream g_port[1].u_stream

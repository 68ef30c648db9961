# ============================================================================
# config.mk : full-size gn_pu on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu
export DESIGN_NICKNAME      = gn_pu

# The PEs and the vector lanes are timing models from their own builds.
# Slang cannot leave gn_array as a black box, because of its type parameters.
SYN_BUILD_DIR              := $(abspath $(WORK_HOME)/..)
export SYNTH_BLACKBOXES     = gn_pe gn_vec_lane
export GN_STA_MODELS        = $(SYN_BUILD_DIR)/pe/results/asap7/gn_pe/base/gn_pe.lib \
                              $(SYN_BUILD_DIR)/lane/results/asap7/gn_vec_lane/base/gn_vec_lane.lib

# The epilogue keeps a 6,144-bit accumulator data FIFO in flops.
export SYNTH_MEMORY_MAX_BITS = 8192

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = pe=u_pe \
                              array=^u_array[./] \
                              vec_lane=^u_vec[./].*u_lane \
                              vec=^u_vec[./] \
                              wfifo=^u_wfifo[./] \
                              abuf=^u_abuf[./] \
                              accbuf=^u_accbuf[./] \
                              dma=^u_dma[./] \
                              seq=^u_seq[./] \
                              pu=.

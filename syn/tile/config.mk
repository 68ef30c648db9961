# ============================================================================
# config.mk : full-size PU tile on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_tile
export DESIGN_NICKNAME      = gn_pu_tile

# The array (with its PEs) and the vector lanes are timing models from their
# own builds.
SYN_BUILD_DIR              := $(abspath $(WORK_HOME)/..)
export SYNTH_BLACKBOXES     = gn_pu_array gn_vec_lane
export GN_STA_MODELS        = $(SYN_BUILD_DIR)/array/results/asap7/gn_pu_array/base/gn_pu_array.lib \
                              $(SYN_BUILD_DIR)/lane/results/asap7/gn_vec_lane/base/gn_vec_lane.lib

# The epilogue keeps a 6,144-bit accumulator data FIFO in flops.
export SYNTH_MEMORY_MAX_BITS = 8192

# units reported by syn/sta.tcl, first match wins; the PU's own glue and the
# tile ports fall into the last
export GN_STA_UNITS         = array=^u_pu[./]u_array \
                              vec_lane=^u_pu[./]u_vec[./].*u_lane \
                              vec=^u_pu[./]u_vec[./] \
                              pu_vec=^u_pu[./]u_pu_vec[./] \
                              wfifo=^u_pu[./]u_wfifo[./] \
                              abuf=^u_pu[./]u_abuf[./] \
                              accbuf=^u_pu[./]u_accbuf[./] \
                              dma=^u_pu[./]u_dma[./] \
                              seq=^u_pu[./]u_seq[./] \
                              coll=^u_pu[./]u_coll[./] \
                              gather=^u_pu[./]u_gather[./] \
                              link=^u_link[./] \
                              thermal=^u_thermal[./] \
                              pu=.

# units checked by syn/sta.tcl for paths from an input to an output
export GN_STA_PORT_UNITS    = u_pu/u_seq u_pu/u_dma u_pu/u_wfifo u_pu/u_abuf u_pu/u_accbuf \
                              u_pu/u_array u_pu/u_vec u_pu/u_pu_vec u_pu/u_coll u_pu/u_gather \
                              u_link u_thermal

# reset checks of syn/sta.tcl: rst_ni reaches only the reset stage, whose
# flop drives the reset of every unit and of the ready gates
export GN_STA_RESET_ENTRY   = u_rst_stage
export GN_STA_RESET_STAGES  = u_rst_stage

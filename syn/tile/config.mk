# ============================================================================
# config.mk : full-size PU tile on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_tile
export DESIGN_NICKNAME      = gn_pu_tile

# The large units of the PU are timing models from their own builds, so this
# build maps only the PU's glue, the sequencer's item control, the vector
# core around its lanes, the weight FIFO, the gather unit, the link router
# and the thermal sensor.
SYN_BUILD_DIR              := $(abspath $(WORK_HOME)/..)
GN_TILE_MODEL               = $(SYN_BUILD_DIR)/$(1)/results/asap7/$(2)/base/$(2).lib
export SYNTH_BLACKBOXES     = gn_pu_array gn_vec_lane gn_seq_feed gn_seq_collect gn_seq_epi \
                              gn_dma gn_abuf gn_accbuf gn_pu_coll gn_pu_vec
export GN_STA_MODELS        = $(call GN_TILE_MODEL,array,gn_pu_array) \
                              $(call GN_TILE_MODEL,lane,gn_vec_lane) \
                              $(call GN_TILE_MODEL,seq_feed,gn_seq_feed) \
                              $(call GN_TILE_MODEL,seq_collect,gn_seq_collect) \
                              $(call GN_TILE_MODEL,seq_epi,gn_seq_epi) \
                              $(call GN_TILE_MODEL,dma,gn_dma) \
                              $(call GN_TILE_MODEL,abuf,gn_abuf) \
                              $(call GN_TILE_MODEL,bankbuf,gn_accbuf) \
                              $(call GN_TILE_MODEL,coll,gn_pu_coll) \
                              $(call GN_TILE_MODEL,pu_vec,gn_pu_vec)

export SYNTH_MEMORY_MAX_BITS = 8192

# units reported by syn/sta.tcl, first match wins; the PU's own glue and the
# tile ports fall into the last
export GN_STA_UNITS         = array=^u_pu[./]u_array\M \
                              vec_lane=^u_pu[./]u_vec[./].*u_lane \
                              vec=^u_pu[./]u_vec[./] \
                              pu_vec=^u_pu[./]u_pu_vec\M \
                              wfifo=^u_pu[./]u_wfifo[./] \
                              abuf=^u_pu[./]u_abuf\M \
                              accbuf=^u_pu[./]u_accbuf\M \
                              dma=^u_pu[./]u_dma\M \
                              seq_feed=^u_pu[./]u_seq[./]u_feed\M \
                              seq_collect=^u_pu[./]u_seq[./]u_collect\M \
                              seq_epi=^u_pu[./]u_seq[./]u_epi\M \
                              seq=^u_pu[./]u_seq[./] \
                              coll=^u_pu[./]u_coll\M \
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

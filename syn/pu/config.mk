# ============================================================================
# config.mk : full-size gn_pu on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu
export DESIGN_NICKNAME      = gn_pu

# The array is synthesized on its own (syn/array) and its netlist is linked
# in for timing, because hierarchical synthesis of the whole PU took 48
# minutes and stopped before mapping.
export SYNTH_BLACKBOXES     = gn_array
export GN_STA_NETLISTS      = $(abspath $(WORK_HOME)/../array)/results/asap7/gn_array/base/1_2_yosys.v

# The epilogue keeps a 6,144-bit accumulator data FIFO in flops.
export SYNTH_MEMORY_MAX_BITS = 8192

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = pe=u_pe[./] \
                              array=^u_array[./] \
                              vec_lane=^u_vec[./].*u_lane[./] \
                              vec=^u_vec[./] \
                              wfifo=^u_wfifo[./] \
                              abuf=^u_abuf[./] \
                              accbuf=^u_accbuf[./] \
                              dma=^u_dma[./] \
                              seq=^u_seq[./] \
                              pu=.

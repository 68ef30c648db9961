# ============================================================================
# config.mk : row engine accumulators on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_vec_row_acc
export DESIGN_NICKNAME      = gn_pu_vec_row_acc

# The staging and held files stay in flops.
export SYNTH_MEMORY_MAX_BITS = 8192

# units reported by syn/sta.tcl
export GN_STA_UNITS         = acc=.

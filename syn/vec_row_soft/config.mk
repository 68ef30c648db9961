# ============================================================================
# config.mk : row engine softmax step on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_pu_vec_row_soft
export DESIGN_NICKNAME      = gn_pu_vec_row_soft

# The group FIFOs stay in flops.
export SYNTH_MEMORY_MAX_BITS = 32768

# units reported by syn/sta.tcl
export GN_STA_UNITS         = soft=.

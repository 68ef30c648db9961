# ============================================================================
# config.mk : result collector of the sequencer on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = gn_seq_collect
export DESIGN_NICKNAME      = gn_seq_collect

export SYNTH_MEMORY_MAX_BITS = 8192

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = collect=.

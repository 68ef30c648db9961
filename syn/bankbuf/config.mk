# ============================================================================
# config.mk : accumulator buffer of one PU on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

# The accumulator buffer has the PU's thirteen ports, eight of them priority
# ports, and is the larger of the two users of gn_bankbuf.
export DESIGN_NAME          = gn_accbuf
export DESIGN_NICKNAME      = gn_accbuf
export VERILOG_TOP_PARAMS   = NumPorts 13 PriorityPorts 8 EccBits 6

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = bank=u_bankbuf[./]gen_bank \
                              bankbuf=.

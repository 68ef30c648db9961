# ============================================================================
# config.mk : activation buffer of one PU on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

# The activation buffer has the PU's four ports, none of them a priority port.
export DESIGN_NAME          = gn_abuf
export DESIGN_NICKNAME      = gn_abuf
export VERILOG_TOP_PARAMS   = NumPorts 4 PriorityPorts 0 EccBits 6

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = bank=u_bankbuf[./]gen_bank \
                              bankbuf=.

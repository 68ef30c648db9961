# ============================================================================
# config.mk : shared control of gn_top on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

# The PUs sit outside this netlist, so their pins are its ports.
export DESIGN_NAME          = gn_ctl
export DESIGN_NICKNAME      = gn_ctl

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = cmd=^u_cmd[./] \
                              dist=^u_dist[./] \
                              ring=^u_ring[./] \
                              regs=^u_regs[./] \
                              errlog=^u_errlog[./] \
                              irq=^u_irq[./] \
                              perf=^u_perf[./] \
                              ctl=.

# units checked by syn/sta.tcl for paths from an input to an output
export GN_STA_PORT_UNITS    = u_cmd u_dist u_ring u_regs u_errlog u_irq u_perf

# reset checks of syn/sta.tcl: rst_ni reaches only the reset stage, whose
# flop drives the reset of every unit and of the ready gates
export GN_STA_RESET_ENTRY   = u_rst_stage
export GN_STA_RESET_STAGES  = u_rst_stage

# ============================================================================
# config.mk : reset tree of gn_top on ASAP7
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

# The tiles are black boxes without a model, so their pins are not timed.
# A unit with a type parameter cannot be a black box, so gn_ctl is built
# whole, as in syn/top.
export DESIGN_NAME          = gn_top
export DESIGN_NICKNAME      = gn_top
export SYNTH_BLACKBOXES     = gn_pu_tile

# units reported by syn/sta.tcl, first match wins
export GN_STA_UNITS         = ctl=^u_ctl[./] \
                              mesh=^gen_mesh \
                              top=.

# reset checks of syn/sta.tcl: rst_ni reaches only the synchronizer, whose
# clears take the asynchronous reset of the chip, and the reset stage of
# gn_ctl drives its ready gates
export GN_STA_RESET_ENTRY   = u_rst_sync
export GN_STA_RESET_ASYNC   = u_rst_sync
export GN_STA_RESET_STAGES  = u_ctl/u_rst_stage

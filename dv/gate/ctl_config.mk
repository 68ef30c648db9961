# ============================================================================
# ctl_config.mk : ORFS synthesis of gn_ctl in the two-PU test build
# ============================================================================

include $(abspath $(dir $(DESIGN_CONFIG))/../../syn/common.mk)

export DESIGN_NAME          = gn_gate_ctl
export DESIGN_NICKNAME      = gn_gate_ctl

export VERILOG_FILES       += $(SYN_REPO_DIR)/dv/gate/gn_gate_ctl.sv
export SDC_FILE             = $(SYN_REPO_DIR)/dv/gate/ctl_constraint.sdc

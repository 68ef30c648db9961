# ============================================================================
# config.mk : ORFS synthesis of gn_pe on ASAP7
# ============================================================================

# make -C $FLOW_HOME DESIGN_CONFIG=<repo>/syn/pe/config.mk WORK_HOME=<repo>/build/syn_pe synth-report

PE_SYN_DIR                := $(abspath $(dir $(DESIGN_CONFIG)))
PE_RTL_DIR                := $(abspath $(PE_SYN_DIR)/../../rtl)

export PLATFORM            = asap7
export DESIGN_NAME         = gn_pe
export DESIGN_NICKNAME     = gn_pe

export VERILOG_FILES       = $(PE_RTL_DIR)/gn_pkg.sv \
                             $(PE_RTL_DIR)/gn_pe.sv
export SDC_FILE            = $(PE_SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE      =

# units reported by syn/sta.tcl
export GN_STA_UNITS        = pe=.

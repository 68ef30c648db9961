# ============================================================================
# common.mk : ASAP7 synthesis settings shared by every build
# ============================================================================

SYN_REPO_DIR               := $(abspath $(dir $(DESIGN_CONFIG))/../..)
SYN_FILE_LIST              := $(shell cd $(SYN_REPO_DIR) && \
                                grep -hv '^-f' rtl/gn_pkg.f rtl/gn_top.f | \
                                awk '!seen[$$0]++')
SYN_MACROS                 := fakeram7_64x256 fakeram7_256x256 fakeram7_256x32

export PLATFORM             = asap7
export VERILOG_FILES        = $(addprefix $(SYN_REPO_DIR)/,$(SYN_FILE_LIST))
export SDC_FILE             = $(abspath $(dir $(DESIGN_CONFIG)))/constraint.sdc

export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export SYNTH_HIERARCHICAL   = 1

# A black-boxed unit has no size estimate, so every module is kept.
export SYNTH_MINIMUM_KEEP_SIZE =

export ADDITIONAL_LEFS      = $(foreach m,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS      = $(foreach m,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE       =
export MACRO_PLACE_HALO     = 2 2
export GDS_ALLOW_EMPTY      = fake.*

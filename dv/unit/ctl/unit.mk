# ============================================================================
# unit.mk : command processor and block control tests
# ============================================================================

VERILATOR ?= verilator

CTL_BUILD   := $(BUILD_DIR)/ctl
CTL_DV      := dv/unit/ctl
CTL_SOURCES := $(RTL_DIR)/gn_pkg.sv $(RTL_DIR)/gn_sram_1rw.sv $(RTL_DIR)/gn_secded_enc.sv \
               $(RTL_DIR)/gn_secded_dec.sv $(RTL_DIR)/gn_fifo.sv $(RTL_DIR)/gn_rst_sync.sv $(RTL_DIR)/gn_rst_stage.sv \
               $(shell sed 's|^rtl/|$(RTL_DIR)/|' $(RTL_DIR)/gn_ctl.f)
# VECTOR and MOE legality and the shapes of X_GATHER come from the reference model
CTL_MODEL   := dv/model/gn_vector.cpp dv/model/gn_fp.cpp dv/model/gn_memory.cpp \
               dv/model/gn_moe.cpp dv/model/gn_partition.cpp dv/model/gn_gemm.cpp \
               dv/model/gn_command.cpp dv/model/gn_collective.cpp
CTL_TB      := $(CTL_DV)/gn_ctl_tb.sv $(CTL_DV)/test_ctl.cpp $(CTL_DV)/ctl_tests.h \
               $(CTL_DV)/ctl_coll_tests.h $(CTL_DV)/ctl_vec_tests.h $(CTL_DV)/ctl_policy_tests.h \
               $(CTL_DV)/ctl_model.h $(CTL_DV)/ctl_public.vlt $(CTL_MODEL)
# The models are small and the run is short, so they are compiled without
# optimization to keep the two builds quick.
CTL_VFLAGS  := --cc --exe --build --vpi --assert --x-assign unique --x-initial unique \
               -Wno-fatal -CFLAGS -std=c++17 -CFLAGS -I$(CURDIR)/$(CTL_DV) \
               -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -ffp-contract=off \
               -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --top-module gn_ctl_tb
CTL_RUN     := +verilator+rand+reset+2 +verilator+seed+11

.PHONY: test-ctl

# four PUs for the full test list, sixteen for placement and the 4x4 chain,
# two for the one-row mesh
$(CTL_BUILD)/pu4/Vgn_ctl_tb: $(CTL_SOURCES) $(CTL_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(CTL_VFLAGS) --Mdir $(CTL_BUILD)/pu4 -GNumPu=4 -CFLAGS -DCTL_PUS=4 \
	    $(CTL_DV)/ctl_public.vlt $(CTL_SOURCES) $(CTL_DV)/gn_ctl_tb.sv $(CTL_DV)/test_ctl.cpp \
	    $(addprefix $(CURDIR)/,$(CTL_MODEL))

$(CTL_BUILD)/pu16/Vgn_ctl_tb: $(CTL_SOURCES) $(CTL_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(CTL_VFLAGS) --Mdir $(CTL_BUILD)/pu16 -GNumPu=16 -CFLAGS -DCTL_PUS=16 \
	    $(CTL_DV)/ctl_public.vlt $(CTL_SOURCES) $(CTL_DV)/gn_ctl_tb.sv $(CTL_DV)/test_ctl.cpp \
	    $(addprefix $(CURDIR)/,$(CTL_MODEL))

$(CTL_BUILD)/pu2/Vgn_ctl_tb: $(CTL_SOURCES) $(CTL_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(CTL_VFLAGS) --Mdir $(CTL_BUILD)/pu2 -GNumPu=2 -CFLAGS -DCTL_PUS=2 \
	    $(CTL_DV)/ctl_public.vlt $(CTL_SOURCES) $(CTL_DV)/gn_ctl_tb.sv $(CTL_DV)/test_ctl.cpp \
	    $(addprefix $(CURDIR)/,$(CTL_MODEL))

# Each build is made just before its run, so that a mutant killed by the
# four-PU run never builds the other two.
test-ctl:
	status=0; \
	for pus in 4 2 16; do \
	  $(MAKE) --no-print-directory $(CTL_BUILD)/pu$$pus/Vgn_ctl_tb || { status=1; continue; }; \
	  $(CTL_BUILD)/pu$$pus/Vgn_ctl_tb $(CTL_RUN) || status=1; \
	done; \
	exit $$status

UNIT_TESTS += test-ctl

# ----------------------------------------------------------------------------
# ATTENTION body legality against the reference model
# ----------------------------------------------------------------------------

CMD_ATTN_BUILD  := $(BUILD_DIR)/cmd_attn
CMD_ATTN_MODEL  := dv/model/gn_attention.cpp dv/model/gn_vector.cpp dv/model/gn_fp.cpp dv/model/gn_memory.cpp
CMD_ATTN_VFLAGS := --cc --exe --build --assert -Wall --x-assign unique --x-initial unique \
                   -CFLAGS -std=c++17 -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -ffp-contract=off

.PHONY: test-cmd-attn

$(CMD_ATTN_BUILD)/Vgn_cmd_attn: $(RTL_DIR)/gn_pkg.sv $(RTL_DIR)/gn_cmd_attn.sv $(CTL_DV)/test_cmd_attn.cpp \
    $(CMD_ATTN_MODEL) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(VERILATOR) $(CMD_ATTN_VFLAGS) --Mdir $(CMD_ATTN_BUILD) --top-module gn_cmd_attn \
	    $(RTL_DIR)/lint/common.vlt $(RTL_DIR)/gn_pkg.sv $(RTL_DIR)/gn_cmd_attn.sv \
	    $(abspath $(CTL_DV)/test_cmd_attn.cpp) $(addprefix $(CURDIR)/,$(CMD_ATTN_MODEL))

test-cmd-attn: $(CMD_ATTN_BUILD)/Vgn_cmd_attn
	$(CMD_ATTN_BUILD)/Vgn_cmd_attn +verilator+rand+reset+2 +verilator+seed+13

UNIT_TESTS += test-cmd-attn

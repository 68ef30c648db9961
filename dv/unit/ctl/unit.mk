# ============================================================================
# unit.mk : command processor and block control tests
# ============================================================================

VERILATOR ?= verilator

CTL_BUILD   := $(BUILD_DIR)/ctl
CTL_DV      := dv/unit/ctl
CTL_SOURCES := $(RTL_DIR)/gn_pkg.sv $(RTL_DIR)/gn_sram_1rw.sv $(RTL_DIR)/gn_secded_enc.sv \
               $(RTL_DIR)/gn_secded_dec.sv $(RTL_DIR)/gn_fifo.sv $(RTL_DIR)/gn_rst_sync.sv \
               $(shell sed 's|^rtl/|$(RTL_DIR)/|' $(RTL_DIR)/gn_ctl.f)
CTL_VFLAGS  := --cc --exe --build -j 2 --vpi --assert --x-assign unique --x-initial unique \
               -Wno-fatal -CFLAGS -O1 -CFLAGS -std=c++17 -CFLAGS -I$(CURDIR)/$(CTL_DV)
CTL_RUN     := +verilator+rand+reset+2 +verilator+seed+11

.PHONY: test-ctl

$(CTL_BUILD)/Vgn_ctl_tb: $(CTL_SOURCES) $(CTL_DV)/gn_ctl_tb.sv $(CTL_DV)/test_ctl.cpp \
    $(CTL_DV)/ctl_tests.h $(CTL_DV)/ctl_model.h $(CTL_DV)/ctl_public.vlt
	$(VERILATOR) $(CTL_VFLAGS) --Mdir $(CTL_BUILD) --top-module gn_ctl_tb \
	    $(CTL_DV)/ctl_public.vlt $(CTL_SOURCES) $(CTL_DV)/gn_ctl_tb.sv $(CTL_DV)/test_ctl.cpp

test-ctl: $(CTL_BUILD)/Vgn_ctl_tb
	$(CTL_BUILD)/Vgn_ctl_tb $(CTL_RUN)

UNIT_TESTS += test-ctl

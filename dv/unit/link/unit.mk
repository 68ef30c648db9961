# ============================================================================
# unit.mk : link router test and credit proof
# ============================================================================

VERILATOR ?= verilator
SBY       ?= sby

LINK_BUILD    := $(BUILD_DIR)/link
LINK_FORMAL   := $(BUILD_DIR)/formal_link
LINK_DV       := dv/unit/link
LINK_SOURCES  := $(shell sed -e '/^-f/d' -e 's|^rtl/|$(RTL_DIR)/|' $(RTL_DIR)/gn_link.f)
LINK_PKG      := $(shell sed 's|^rtl/|$(RTL_DIR)/|' $(RTL_DIR)/gn_pkg.f)
LINK_VFLAGS   := --cc --exe --build --assert --x-assign unique --x-initial unique \
                 -Wno-fatal -CFLAGS -O1 -CFLAGS -std=c++17
LINK_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+7

.PHONY: test-link formal-link

$(LINK_BUILD)/Vgn_link_tb: $(LINK_PKG) $(LINK_SOURCES) $(RTL_DIR)/lint/link.vlt \
    $(LINK_DV)/gn_link_tb.sv $(LINK_DV)/test_link.cpp
	@mkdir -p $(@D)
	$(VERILATOR) $(LINK_VFLAGS) --Mdir $(LINK_BUILD) --top-module gn_link_tb \
	    $(RTL_DIR)/lint/link.vlt $(LINK_PKG) $(LINK_SOURCES) $(LINK_DV)/gn_link_tb.sv \
	    $(LINK_DV)/test_link.cpp

test-link: $(LINK_BUILD)/Vgn_link_tb
	$(LINK_BUILD)/Vgn_link_tb $(LINK_RUN_ARGS)

formal-link:
	@mkdir -p $(LINK_FORMAL)
	@rm -rf $(LINK_FORMAL)/credit
	cd formal/link && TMPDIR=/tmp $(SBY) -f credit.sby -d $(CURDIR)/$(LINK_FORMAL)/credit
	@grep -q "^PASS" $(LINK_FORMAL)/credit/status || { echo "formal-link: proof not passed"; exit 1; }

UNIT_TESTS     += test-link
FORMAL_TARGETS += formal-link

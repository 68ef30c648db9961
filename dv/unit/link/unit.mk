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
                 -Wno-fatal -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" -CFLAGS -std=c++17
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

# The proof also runs in make test, so it ends with the closing line of a test
formal-link:
	@mkdir -p $(LINK_FORMAL)
	@rm -rf $(LINK_FORMAL)/credit
	cd formal/link && TMPDIR=/tmp $(SBY) -f credit.sby -d $(CURDIR)/$(LINK_FORMAL)/credit || true
	@if grep -q "^PASS" $(LINK_FORMAL)/credit/status 2>/dev/null; then \
	  echo "1 passed, 0 failed"; \
	else \
	  echo "FAIL credit_conservation"; echo "0 passed, 1 failed"; exit 1; \
	fi

UNIT_TESTS     += test-link formal-link
FORMAL_TARGETS += formal-link

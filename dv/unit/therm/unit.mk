# ============================================================================
# unit.mk : thermal governor unit test
# ============================================================================

VERILATOR ?= verilator

THERM_BUILD    := $(BUILD_DIR)/therm
THERM_DV       := dv/unit/therm
THERM_PKG      := $(shell sed 's|^rtl/|$(RTL_DIR)/|' $(RTL_DIR)/gn_pkg.f)
THERM_VFLAGS   := --cc --exe --build --assert --x-assign unique --x-initial unique \
                  -Wno-fatal -CFLAGS -O1 -CFLAGS -std=c++17
THERM_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+13
THERM_LOGS     ?= $(THERM_BUILD)

.PHONY: test-therm

$(THERM_BUILD)/Vgn_thermal_tb: $(THERM_PKG) $(RTL_DIR)/gn_thermal.sv $(THERM_DV)/gn_thermal_tb.sv \
    $(THERM_DV)/test_thermal.cpp
	@mkdir -p $(@D)
	$(VERILATOR) $(THERM_VFLAGS) --Mdir $(THERM_BUILD) --top-module gn_thermal_tb \
	    $(THERM_PKG) $(RTL_DIR)/gn_thermal.sv $(THERM_DV)/gn_thermal_tb.sv $(THERM_DV)/test_thermal.cpp

test-therm: $(THERM_BUILD)/Vgn_thermal_tb
	@mkdir -p $(THERM_LOGS); \
	$(THERM_BUILD)/Vgn_thermal_tb $(THERM_RUN_ARGS) > $(THERM_LOGS)/test.log 2>&1; status=$$?; \
	grep -v "passed, [0-9]* failed$$" $(THERM_LOGS)/test.log | head -40; \
	total=$$(grep -E "^[0-9]+ passed, [0-9]+ failed$$" $(THERM_LOGS)/test.log | tail -1); \
	[ -n "$$total" ] || { echo "FAIL: test-therm gave no closing line"; exit 1; }; \
	echo "$$total"; exit $$status

UNIT_TESTS += test-therm

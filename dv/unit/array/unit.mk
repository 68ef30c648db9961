# ============================================================================
# unit.mk : gn_array unit test at array_dim 32 and 8
# ============================================================================

VERILATOR ?= verilator

ARRAY_TB_DIR := dv/unit/array
ARRAY_DIMS   := 32 8
ARRAY_LOGS   ?= $(BUILD_DIR)/array
ARRAY_DEPS   := $(RTL_DIR)/gn_array.f $(RTL_DIR)/lint/array.vlt \
                $(shell sed -n 's|^rtl/|$(RTL_DIR)/|p' $(RTL_DIR)/gn_array.f) \
                $(RTL_DIR)/gn_pkg.sv \
                $(ARRAY_TB_DIR)/gn_array_harness.sv $(ARRAY_TB_DIR)/tb_array.cpp
# Constructor code of the 1,024 PEs runs once, so it is compiled without
# optimization to shorten the build.
ARRAY_VFLAGS := --cc --exe --build --assert -Wall \
                --x-assign unique --x-initial unique \
                --top-module gn_array_harness \
                -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

UNIT_TESTS += test-array

.PHONY: test-array
test-array: $(foreach dim,$(ARRAY_DIMS),$(BUILD_DIR)/array/d$(dim)/Vgn_array_harness)
	@status=0; pids=""; \
	for dim in $(ARRAY_DIMS); do \
	  mkdir -p $(ARRAY_LOGS)/d$$dim; \
	  $(BUILD_DIR)/array/d$$dim/Vgn_array_harness +verilator+rand+reset+2 +verilator+seed+7 \
	    > $(ARRAY_LOGS)/d$$dim/run.log 2>&1 & pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	cat $(foreach dim,$(ARRAY_DIMS),$(ARRAY_LOGS)/d$(dim)/run.log); \
	cat $(foreach dim,$(ARRAY_DIMS),$(ARRAY_LOGS)/d$(dim)/run.log) | \
	  awk -v status=$$status -v runs=$(words $(ARRAY_DIMS)) \
	    '/^[0-9]+ passed, [0-9]+ failed$$/ { passed += $$1; failed += $$3; seen++ } \
	     END { if (seen != runs) failed += runs - seen; \
	           print passed " passed, " failed " failed"; exit (failed || status) ? 1 : 0 }'

$(BUILD_DIR)/array/d%/Vgn_array_harness: $(ARRAY_DEPS)
	@mkdir -p $(BUILD_DIR)/array/d$*
	$(VERILATOR) $(ARRAY_VFLAGS) -GDim=$* -CFLAGS -DDIM=$* \
	  --Mdir $(BUILD_DIR)/array/d$* \
	  $(RTL_DIR)/lint/array.vlt -f $(RTL_DIR)/gn_array.f \
	  $(ARRAY_TB_DIR)/gn_array_harness.sv $(abspath $(ARRAY_TB_DIR)/tb_array.cpp)

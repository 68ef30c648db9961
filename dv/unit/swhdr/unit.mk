# ============================================================================
# unit.mk : register header check
# ============================================================================

SWHDR_BUILD := $(BUILD_DIR)/swhdr
SWHDR_CC    ?= cc

.PHONY: test-swhdr
test-swhdr:
	mkdir -p $(SWHDR_BUILD)
	$(SWHDR_CC) -std=c11 -D_GNU_SOURCE -Wall -Wextra -Werror -O1 -Isw/include \
	  -o $(SWHDR_BUILD)/gn_regs_check dv/unit/swhdr/gn_regs_check.c
	$(SWHDR_BUILD)/gn_regs_check $(RTL_DIR)/gn_pkg.sv

UNIT_TESTS += test-swhdr

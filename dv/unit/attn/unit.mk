# ============================================================================
# unit.mk : attention sequencer units
# ============================================================================

VERILATOR ?= verilator

ATTN_TILE_BUILD := $(BUILD_DIR)/attn_tile

.PHONY: test-attn-tile

$(ATTN_TILE_BUILD)/Vgn_seq_attn_tile: $(RTL_DIR)/gn_seq_attn_tile.sv dv/unit/attn/test_attn_tile.cpp
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build --assert -Wall --x-assign unique --x-initial unique \
	    -CFLAGS -O1 -CFLAGS -std=c++17 --Mdir $(ATTN_TILE_BUILD) --top-module gn_seq_attn_tile \
	    $(RTL_DIR)/lint/pu.vlt $(RTL_DIR)/gn_seq_attn_tile.sv $(abspath dv/unit/attn/test_attn_tile.cpp)

test-attn-tile: $(ATTN_TILE_BUILD)/Vgn_seq_attn_tile
	$(ATTN_TILE_BUILD)/Vgn_seq_attn_tile +verilator+rand+reset+2 +verilator+seed+19

UNIT_TESTS += test-attn-tile

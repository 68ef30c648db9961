# ============================================================================
# unit.mk : stream DMA unit test and tracker proof
# ============================================================================

VERILATOR ?= verilator
SBY       ?= sby

DMA_BUILD    := $(BUILD_DIR)/dma
DMA_FORMAL   := $(BUILD_DIR)/formal_dma
DMA_DV       := dv/unit/dma
DMA_SOURCES  := $(shell sed -e '/^-f/d' -e 's|^rtl/|$(RTL_DIR)/|' $(RTL_DIR)/gn_dma.f)
DMA_PKG      := $(shell sed 's|^rtl/|$(RTL_DIR)/|' $(RTL_DIR)/gn_pkg.f)
DMA_VFLAGS   := --cc --exe --build --assert --x-assign unique --x-initial unique \
                -Wno-fatal -CFLAGS -O1 -CFLAGS -std=c++17
DMA_TB_FLAGS := --vpi -CFLAGS -I$(CURDIR)/dv/unit/mem
DMA_WFIFO    := $(RTL_DIR)/gn_sram_1rw.sv $(RTL_DIR)/gn_secded_enc.sv $(RTL_DIR)/gn_secded_dec.sv \
                $(RTL_DIR)/gn_wfifo.sv
DMA_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+11
DMA_LOGS     ?= $(DMA_BUILD)

.PHONY: test-dma formal-dma

$(DMA_BUILD)/Vgn_dma_tb: $(DMA_PKG) $(DMA_SOURCES) $(DMA_WFIFO) $(DMA_DV)/gn_dma_tb.sv $(DMA_DV)/test_dma.cpp \
    dv/unit/mem/mem_public.vlt dv/unit/mem/tb_flip.h
	@mkdir -p $(@D)
	$(VERILATOR) $(DMA_VFLAGS) $(DMA_TB_FLAGS) --Mdir $(DMA_BUILD) --top-module gn_dma_tb \
	    dv/unit/mem/mem_public.vlt $(DMA_PKG) $(DMA_SOURCES) $(DMA_WFIFO) $(DMA_DV)/gn_dma_tb.sv \
	    $(DMA_DV)/test_dma.cpp

$(DMA_BUILD)/track/Vgn_dma_track_fv: $(DMA_PKG) $(RTL_DIR)/gn_dma_pkg.sv $(RTL_DIR)/gn_dma_rd_track.sv \
    formal/dma/gn_dma_track_fv.sv $(DMA_DV)/test_track.cpp
	@mkdir -p $(@D)
	$(VERILATOR) $(DMA_VFLAGS) --public-flat-rw --Mdir $(DMA_BUILD)/track --top-module gn_dma_track_fv \
	    $(DMA_PKG) $(RTL_DIR)/gn_dma_pkg.sv $(RTL_DIR)/gn_dma_rd_track.sv formal/dma/gn_dma_track_fv.sv \
	    $(DMA_DV)/test_track.cpp

test-dma: $(DMA_BUILD)/Vgn_dma_tb $(DMA_BUILD)/track/Vgn_dma_track_fv
	@status=0; passed=0; failed=0; mkdir -p $(DMA_LOGS); \
	for run in track/Vgn_dma_track_fv Vgn_dma_tb; do \
	  $(DMA_BUILD)/$$run $(DMA_RUN_ARGS) > $(DMA_LOGS)/$$(basename $$run).log 2>&1 || status=1; \
	  grep -v "Assertion failed\|passed, [0-9]* failed$$" $(DMA_LOGS)/$$(basename $$run).log; \
	  grep "^checks:" $(DMA_LOGS)/$$(basename $$run).log; \
	  total=$$(grep -E "^[0-9]+ passed, [0-9]+ failed$$" $(DMA_LOGS)/$$(basename $$run).log | tail -1); \
	  [ -n "$$total" ] || { echo "FAIL: $$run gave no closing line"; status=1; failed=$$((failed + 1)); continue; }; \
	  passed=$$((passed + $$(echo $$total | cut -d' ' -f1))); \
	  failed=$$((failed + $$(echo $$total | cut -d' ' -f3))); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] || status=1; \
	exit $$status

formal-dma:
	@mkdir -p $(DMA_FORMAL)
	@rm -rf $(DMA_FORMAL)/track
	cd formal/dma && TMPDIR=/tmp $(SBY) -f track.sby -d $(CURDIR)/$(DMA_FORMAL)/track
	@grep -q "^PASS" $(DMA_FORMAL)/track/status || { echo "formal-dma: proof not passed"; exit 1; }

UNIT_TESTS     += test-dma
FORMAL_TARGETS += formal-dma

# ----------------------------------------------------------------------------
# Attention descriptors through the address generator, against section 9.1.5
# ----------------------------------------------------------------------------

ATTN_DESC_BUILD := $(BUILD_DIR)/attn_desc
ATTN_DESC_MODEL := dv/model/gn_attention.cpp dv/model/gn_vector.cpp dv/model/gn_fp.cpp dv/model/gn_memory.cpp
ATTN_DESC_RTL   := $(DMA_PKG) $(RTL_DIR)/gn_dma_pkg.sv $(RTL_DIR)/gn_dma_agen.sv $(RTL_DIR)/gn_seq_attn_desc.sv

.PHONY: test-attn-desc

$(ATTN_DESC_BUILD)/Vgn_attn_desc_tb: $(ATTN_DESC_RTL) $(DMA_DV)/gn_attn_desc_tb.sv $(DMA_DV)/test_attn_desc.cpp \
    $(ATTN_DESC_MODEL) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build --assert -Wall -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
	    --x-assign unique --x-initial unique -CFLAGS -O1 -CFLAGS -std=c++17 -CFLAGS -I$(CURDIR)/dv/model --Mdir $(ATTN_DESC_BUILD) \
	    --top-module gn_attn_desc_tb $(RTL_DIR)/lint/common.vlt $(RTL_DIR)/lint/dma.vlt $(ATTN_DESC_RTL) \
	    $(DMA_DV)/gn_attn_desc_tb.sv $(abspath $(DMA_DV)/test_attn_desc.cpp) \
	    $(addprefix $(CURDIR)/,$(ATTN_DESC_MODEL))

test-attn-desc: $(ATTN_DESC_BUILD)/Vgn_attn_desc_tb
	$(ATTN_DESC_BUILD)/Vgn_attn_desc_tb +verilator+rand+reset+2 +verilator+seed+17

UNIT_TESTS += test-attn-desc

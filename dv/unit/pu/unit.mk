# ============================================================================
# unit.mk : processing unit test with HBM models and GEMM reference
# ============================================================================

VERILATOR ?= verilator

PU_BUILD    := $(BUILD_DIR)/pu
PU_DV       := dv/unit/pu
PU_MODEL    := $(abspath dv/model/gn_vector.cpp dv/model/gn_fp.cpp dv/model/gn_memory.cpp)
PU_MODEL_H  := dv/model/gn_vector.h dv/model/gn_fp.h dv/model/gn_memory.h dv/model/gn_vec_tables.h \
               dv/tests/gn_wide_cases.h
PU_LISTS    := $(RTL_DIR)/gn_mem.f $(RTL_DIR)/gn_array.f $(RTL_DIR)/gn_vec.f \
               $(RTL_DIR)/gn_dma.f $(RTL_DIR)/gn_pu.f

# flatten the lists, expanding nested -f lines and dropping repeated files
PU_SOURCES   = $(shell for list in $(PU_LISTS); do \
                 sed -e 's|^-f *rtl/\(.*\)|cat $(RTL_DIR)/\1|e' $$list; \
               done | sed -e 's|^rtl/|$(RTL_DIR)/|' | awk 'NF && !seen[$$0]++')
PU_WAIVERS   = $(wildcard $(RTL_DIR)/lint/*.vlt)
# Constructor code runs once, so it is compiled without optimization
# the collective read stand-in serves the PU until the DMA answers collective reads
PU_VFLAGS   := --cc --exe --build --assert --x-assign unique \
               --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
               -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" -CFLAGS -std=c++17 -CFLAGS -I$(abspath $(PU_DV)) \
               -CFLAGS -I$(abspath dv/model) -CFLAGS -I$(abspath dv/tests)
PU_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+5
PU_LOGS     ?= $(PU_BUILD)/logs

# The layout configuration is the second configuration of the same bench,
# so it runs in make regress only
UNIT_TESTS    += test-pu
REGRESS_TESTS += test-pu-layout

.PHONY: test-pu test-pu-known test-pu-layout

$(PU_BUILD)/Vgn_pu_tb: $(PU_LISTS) $(PU_SOURCES) $(PU_DV)/gn_pu_tb.sv $(PU_DV)/tb_pu.cpp \
                       $(PU_DV)/gemm_ref.h $(PU_DV)/coll_ref.h $(PU_DV)/vec_cases.h $(PU_DV)/vec_head_cases.h $(PU_DV)/vec_row_cases.h $(PU_DV)/mut_vec_cases.h $(PU_DV)/vec_norm_cases.h $(PU_DV)/gemm_long_cases.h \
                       $(PU_DV)/mut_seq_cases.h $(PU_DV)/hold_cases.h $(PU_DV)/vec_side_cases.h $(PU_MODEL) $(PU_MODEL_H)
	@mkdir -p $(PU_BUILD)
	$(VERILATOR) $(PU_VFLAGS) --Mdir $(PU_BUILD) --top-module gn_pu_tb \
	    $(PU_SOURCES) $(PU_DV)/gn_pu_tb.sv $(abspath $(PU_DV)/tb_pu.cpp) $(PU_MODEL)

# The cases are dealt to shards that run side by side
PU_SHARDS        ?= 3
PU_LAYOUT_SHARDS ?= 2

# Each case runs in a process of its own, so that the cases of
# dv/tests/regress_only.txt can be left out of make test
test-pu: $(PU_BUILD)/Vgn_pu_tb
	bash dv/tests/gn_run_shards.sh --queue test-pu $(PU_BUILD)/Vgn_pu_tb $(PU_SHARDS) $(PU_LOGS) $(PU_RUN_ARGS)

# the same testbench on the 8x8 layout configuration
$(BUILD_DIR)/pu_layout/Vgn_pu_tb: $(PU_LISTS) $(PU_SOURCES) $(PU_DV)/gn_pu_tb.sv \
                                  $(PU_DV)/tb_pu.cpp $(PU_DV)/gemm_ref.h $(PU_DV)/coll_ref.h \
                                  $(PU_DV)/vec_cases.h $(PU_DV)/vec_head_cases.h $(PU_DV)/vec_row_cases.h $(PU_DV)/mut_vec_cases.h $(PU_DV)/vec_norm_cases.h $(PU_DV)/gemm_long_cases.h $(PU_DV)/mut_seq_cases.h $(PU_DV)/hold_cases.h $(PU_DV)/vec_side_cases.h $(PU_MODEL) \
                                  $(PU_MODEL_H)
	@mkdir -p $(BUILD_DIR)/pu_layout
	$(VERILATOR) $(PU_VFLAGS) -DGN_PU_TB_LAYOUT -CFLAGS -DGN_PU_DIM=8 \
	    --Mdir $(BUILD_DIR)/pu_layout --top-module gn_pu_tb \
	    $(PU_SOURCES) $(PU_DV)/gn_pu_tb.sv $(abspath $(PU_DV)/tb_pu.cpp) $(PU_MODEL)

test-pu-layout: $(BUILD_DIR)/pu_layout/Vgn_pu_tb
	bash dv/tests/gn_run_shards.sh $(BUILD_DIR)/pu_layout/Vgn_pu_tb $(PU_LAYOUT_SHARDS) \
	  $(BUILD_DIR)/pu_layout/logs $(PU_RUN_ARGS)


# cases listed as known issues, counted as failures here
test-pu-known: $(PU_BUILD)/Vgn_pu_tb
	$(PU_BUILD)/Vgn_pu_tb $(PU_RUN_ARGS) +known

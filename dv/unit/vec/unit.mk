# ============================================================================
# unit.mk : vector core epilogue test
# ============================================================================

VERILATOR ?= verilator

VEC_BUILD    := $(BUILD_DIR)/vec
VEC_DV       := dv/unit/vec
VEC_SOURCES  := $(RTL_DIR)/gn_vec.f $(RTL_DIR)/gn_pkg.f \
                $(shell sed -n 's|^rtl/|$(RTL_DIR)/|p' $(RTL_DIR)/gn_pkg.f $(RTL_DIR)/gn_vec.f)
VEC_VFLAGS   := --cc --exe --build --assert --x-assign unique --x-initial unique \
                -O3 -CFLAGS -O2 -CFLAGS -std=c++17 -CFLAGS -ffp-contract=off \
                -CFLAGS -I$(CURDIR)/$(VEC_DV)
VEC_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+11

.PHONY: test-vec test-vec-sfu

$(VEC_BUILD)/Vgn_vec: $(VEC_SOURCES) $(RTL_DIR)/lint/vec.vlt $(VEC_DV)/test_vec.cpp \
    $(VEC_DV)/vec_model.h
	@mkdir -p $(@D)
	$(VERILATOR) $(VEC_VFLAGS) --Mdir $(VEC_BUILD) --top-module gn_vec \
	    $(RTL_DIR)/lint/vec.vlt -f $(RTL_DIR)/gn_vec.f $(VEC_DV)/test_vec.cpp

test-vec: $(VEC_BUILD)/Vgn_vec
	$(VEC_BUILD)/Vgn_vec $(VEC_RUN_ARGS)

UNIT_TESTS += test-vec

# ----------------------------------------------------------------------------
# Special-function units against the reference model
# ----------------------------------------------------------------------------

SFU_BUILD   := $(BUILD_DIR)/vec_sfu
SFU_MODEL   := dv/model/gn_vector.cpp dv/model/gn_fp.cpp dv/model/gn_memory.cpp
SFU_VFLAGS  := --cc --exe --build --assert --x-assign unique --x-initial unique \
               -O3 -CFLAGS -O2 -CFLAGS -std=c++17 -CFLAGS -ffp-contract=off \
               -CFLAGS -fno-fast-math -CFLAGS -I$(CURDIR)/dv/model
SFU_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+23

$(SFU_BUILD)/Vgn_vec_sfu_tb: $(VEC_SOURCES) $(RTL_DIR)/lint/vec.vlt $(VEC_DV)/gn_vec_sfu_tb.sv \
    $(VEC_DV)/test_vec_sfu.cpp $(SFU_MODEL) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(VERILATOR) $(SFU_VFLAGS) --Mdir $(SFU_BUILD) --top-module gn_vec_sfu_tb \
	    $(RTL_DIR)/lint/vec.vlt -f $(RTL_DIR)/gn_vec.f $(VEC_DV)/gn_vec_sfu_tb.sv \
	    $(VEC_DV)/test_vec_sfu.cpp $(addprefix $(CURDIR)/,$(SFU_MODEL))

test-vec-sfu: $(SFU_BUILD)/Vgn_vec_sfu_tb
	$(PYTHON) scripts/gn_vec_tables.py --check dv/model/gn_vec_tables.h --rtl $(RTL_DIR)/gn_vec_tab_pkg.sv
	$(SFU_BUILD)/Vgn_vec_sfu_tb $(SFU_RUN_ARGS)

UNIT_TESTS += test-vec-sfu

# ----------------------------------------------------------------------------
# Streaming top-k unit against the reference model
# ----------------------------------------------------------------------------

TOPK_BUILD    := $(BUILD_DIR)/vec_topk
TOPK_MODEL    := dv/model/gn_vector.cpp dv/model/gn_fp.cpp dv/model/gn_memory.cpp
TOPK_VFLAGS   := --cc --exe --build --assert -Wall -Wno-UNUSEDPARAM \
                 --x-assign unique --x-initial unique \
                 -O3 -CFLAGS -O2 -CFLAGS -std=c++17 -CFLAGS -ffp-contract=off \
                 -CFLAGS -fno-fast-math -CFLAGS -I$(CURDIR)/dv/model
TOPK_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+29

.PHONY: test-vec-topk

$(TOPK_BUILD)/Vgn_vec_topk: $(VEC_SOURCES) $(RTL_DIR)/lint/vec.vlt $(VEC_DV)/test_vec_topk.cpp \
    $(TOPK_MODEL) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(VERILATOR) $(TOPK_VFLAGS) --Mdir $(TOPK_BUILD) --top-module gn_vec_topk \
	    $(RTL_DIR)/lint/vec.vlt -f $(RTL_DIR)/gn_vec.f \
	    $(abspath $(VEC_DV)/test_vec_topk.cpp) $(addprefix $(CURDIR)/,$(TOPK_MODEL))

test-vec-topk: $(TOPK_BUILD)/Vgn_vec_topk
	$(TOPK_BUILD)/Vgn_vec_topk $(TOPK_RUN_ARGS)

UNIT_TESTS += test-vec-topk

# ----------------------------------------------------------------------------
# Attention block step against the reference model
# ----------------------------------------------------------------------------

ATTN_BUILD    := $(BUILD_DIR)/vec_attn
ATTN_RTL      := $(addprefix $(RTL_DIR)/,gn_pu_vec_attn_pkg.sv gn_pu_vec_attn_max.sv gn_pu_vec_attn_p.sv gn_pu_vec_attn_pword.sv \
                 gn_pu_vec_attn_state.sv gn_pu_vec_attn_comb.sv gn_pu_vec_attn_out.sv gn_pu_vec_attn.sv)
ATTN_MODEL    := dv/model/gn_attention.cpp dv/model/gn_vector.cpp dv/model/gn_fp.cpp dv/model/gn_memory.cpp
ATTN_VFLAGS   := --cc --exe --build --assert -Wall -Wno-UNUSEDPARAM \
                 --x-assign unique --x-initial unique \
                 -O3 -CFLAGS -O1 -CFLAGS -std=c++17 -CFLAGS -ffp-contract=off \
                 -CFLAGS -fno-fast-math -CFLAGS -I$(CURDIR)/dv/model --build-jobs 2 --output-split 20000
ATTN_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+31

.PHONY: test-vec-attn

$(ATTN_BUILD)/Vgn_pu_vec_attn: $(VEC_SOURCES) $(ATTN_RTL) $(RTL_DIR)/lint/vec.vlt $(VEC_DV)/test_vec_attn.cpp \
    $(ATTN_MODEL) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(VERILATOR) $(ATTN_VFLAGS) --Mdir $(ATTN_BUILD) --top-module gn_pu_vec_attn \
	    $(RTL_DIR)/lint/vec.vlt -f $(RTL_DIR)/gn_vec.f $(ATTN_RTL) \
	    $(abspath $(VEC_DV)/test_vec_attn.cpp) $(addprefix $(CURDIR)/,$(ATTN_MODEL))

test-vec-attn: $(ATTN_BUILD)/Vgn_pu_vec_attn
	$(ATTN_BUILD)/Vgn_pu_vec_attn $(ATTN_RUN_ARGS)

UNIT_TESTS += test-vec-attn

# ----------------------------------------------------------------------------
# Exact two-product unit against a fixed-point sum
# ----------------------------------------------------------------------------

DOT2_BUILD    := $(BUILD_DIR)/vec_dot2
DOT2_CASES    := dv/tests/cases/vec_dot2_directed.txt
DOT2_VFLAGS   := --cc --exe --build --assert -Wall -Wno-UNUSEDPARAM \
                 --x-assign unique --x-initial unique \
                 -O3 -CFLAGS -O2 -CFLAGS -std=c++17 -CFLAGS -ffp-contract=off \
                 -CFLAGS -fno-fast-math
DOT2_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+37 +cases=$(DOT2_CASES)

.PHONY: test-vec-dot2

$(DOT2_BUILD)/Vgn_vec_dot2: $(VEC_SOURCES) $(RTL_DIR)/lint/vec.vlt $(VEC_DV)/test_vec_dot2.cpp
	@mkdir -p $(@D)
	$(VERILATOR) $(DOT2_VFLAGS) --Mdir $(DOT2_BUILD) --top-module gn_vec_dot2 \
	    $(RTL_DIR)/lint/vec.vlt -f $(RTL_DIR)/gn_vec.f $(abspath $(VEC_DV)/test_vec_dot2.cpp)

test-vec-dot2: $(DOT2_BUILD)/Vgn_vec_dot2 $(DOT2_CASES)
	$(DOT2_BUILD)/Vgn_vec_dot2 $(DOT2_RUN_ARGS)

UNIT_TESTS += test-vec-dot2

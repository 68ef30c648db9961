# ============================================================================
# top.mk : reference model, NumPy checks and gn_top tests
# ============================================================================

VERILATOR ?= verilator
CXX       ?= g++
PYTHON    ?= python3

TOP_BUILD   := $(BUILD_DIR)/top
PY_BUILD    := $(BUILD_DIR)/py
TOP_MODEL   := dv/model
TOP_HARNESS := dv/harness
TOP_TESTS   := dv/tests

MODEL_SRCS := $(TOP_MODEL)/gn_fp.cpp $(TOP_MODEL)/gn_memory.cpp $(TOP_MODEL)/gn_command.cpp \
              $(TOP_MODEL)/gn_gemm.cpp $(TOP_MODEL)/gn_model.cpp
MODEL_HDRS := $(wildcard $(TOP_MODEL)/*.h)

# The model relies on IEEE round-to-nearest-even with subnormals, so no
# fast-math and no contraction of multiply and add.
MODEL_CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -ffp-contract=off -fno-fast-math

TB_SRCS := $(MODEL_SRCS) $(TOP_HARNESS)/gn_harness.cpp $(TOP_TESTS)/gn_scoreboard.cpp \
           $(TOP_TESTS)/gn_top_tests.cpp
TB_HDRS := $(MODEL_HDRS) $(wildcard $(TOP_HARNESS)/*.h) $(wildcard $(TOP_TESTS)/*.h)
TB_RTL  := $(wildcard $(RTL_DIR)/*.sv) $(wildcard $(RTL_DIR)/*.f) $(wildcard $(RTL_DIR)/lint/*.vlt) \
           $(TOP_HARNESS)/gn_tb_top.sv $(TOP_HARNESS)/gn_tb.vlt

# The verilated design is built once into a library, so that a change in the
# harness or the tests recompiles only those files.
TB_VFLAGS := --cc --build -j 2 --assert -Wno-fatal \
             --x-assign unique --x-initial unique \
             --top-module gn_tb_top --prefix Vgn_tb_top \
             -CFLAGS "-O1"

VERILATOR_ROOT_DIR = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
TB_CXXFLAGS = -O1 -std=c++17 -ffp-contract=off -fno-fast-math \
              -I$(TOP_MODEL) -I$(TOP_HARNESS) -I$(TOP_TESTS) \
              -isystem $(VERILATOR_ROOT_DIR)/include -isystem $(VERILATOR_ROOT_DIR)/include/vltstd

TB_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+11

UNIT_TESTS += test-model test-py test-top

.PHONY: test-model test-py test-top perf

# ----------------------------------------------------------------------------
# Reference model
# ----------------------------------------------------------------------------

$(TOP_BUILD)/model/gn_model_check: $(MODEL_SRCS) $(MODEL_HDRS) $(TOP_MODEL)/gn_model_check.cpp
	@mkdir -p $(dir $@)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_SRCS) $(TOP_MODEL)/gn_model_check.cpp

$(TOP_BUILD)/model/gn_model_dump: $(MODEL_SRCS) $(MODEL_HDRS) $(TOP_MODEL)/gn_model_dump.cpp
	@mkdir -p $(dir $@)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_SRCS) $(TOP_MODEL)/gn_model_dump.cpp

test-model: $(TOP_BUILD)/model/gn_model_check
	$(TOP_BUILD)/model/gn_model_check

# ----------------------------------------------------------------------------
# NumPy and ml-dtypes check of the model
# ----------------------------------------------------------------------------

$(PY_BUILD)/venv/.installed: dv/py/requirements.txt
	@mkdir -p $(PY_BUILD)
	$(PYTHON) -m venv $(PY_BUILD)/venv
	$(PY_BUILD)/venv/bin/pip install --quiet --disable-pip-version-check -r dv/py/requirements.txt
	@touch $@

test-py: $(TOP_BUILD)/model/gn_model_dump $(PY_BUILD)/venv/.installed
	$(TOP_BUILD)/model/gn_model_dump > $(PY_BUILD)/model_dump.txt
	$(PY_BUILD)/venv/bin/python dv/py/check_model.py $(PY_BUILD)/model_dump.txt

# ----------------------------------------------------------------------------
# gn_top tests, GnCfgDual and GnCfgFull
# ----------------------------------------------------------------------------

$(TOP_BUILD)/dual/libVgn_tb_top.a: $(TB_RTL)
	@mkdir -p $(TOP_BUILD)/dual
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(TOP_BUILD)/dual \
	  $(wildcard $(RTL_DIR)/lint/*.vlt) $(TOP_HARNESS)/gn_tb.vlt -f $(RTL_DIR)/gn_top.f $(TOP_HARNESS)/gn_tb_top.sv

# Verilating sixteen PUs needs more memory than a shared machine may spare, so
# the build is capped and fails cleanly instead of exhausting the host.
TOP_FULL_MEMORY_KB ?= 10000000

$(TOP_BUILD)/full/libVgn_tb_top.a: $(TB_RTL)
	@mkdir -p $(TOP_BUILD)/full
	@start=$$(date +%s); ulimit -v $(TOP_FULL_MEMORY_KB); \
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(TOP_BUILD)/full +define+GN_TB_FULL \
	  $(wildcard $(RTL_DIR)/lint/*.vlt) $(TOP_HARNESS)/gn_tb.vlt -f $(RTL_DIR)/gn_top.f $(TOP_HARNESS)/gn_tb_top.sv || exit 1; \
	echo "perf: GnCfgFull verilator build took $$(( $$(date +%s) - start )) s" | tee $(TOP_BUILD)/full/build_time.txt

$(TOP_BUILD)/%/tb/gn_tb: $(TOP_BUILD)/%/libVgn_tb_top.a $(TB_SRCS) $(TB_HDRS)
	@mkdir -p $(dir $@)
	$(CXX) $(TB_CXXFLAGS) -I$(TOP_BUILD)/$* $(if $(filter full,$*),-DGN_TB_FULL) -o $@ $(TB_SRCS) \
	  $(TOP_BUILD)/$*/libVgn_tb_top.a $(TOP_BUILD)/$*/libverilated.a -pthread -latomic

test-top: $(TOP_BUILD)/dual/tb/gn_tb
	$(TOP_BUILD)/dual/tb/gn_tb $(TB_RUN_ARGS)

perf: $(TOP_BUILD)/full/tb/gn_tb
	@cat $(TOP_BUILD)/full/build_time.txt
	@start=$$(date +%s); \
	$(TOP_BUILD)/full/tb/gn_tb $(TB_RUN_ARGS) --test perf; status=$$?; \
	echo "perf: run took $$(( $$(date +%s) - start )) s"; exit $$status

# ============================================================================
# top.mk : reference model, NumPy checks and gn_top tests
# ============================================================================

VERILATOR ?= verilator
CXX       ?= g++
PYTHON    ?= python3

TOP_BUILD   ?= $(BUILD_DIR)/top
PY_BUILD    := $(BUILD_DIR)/py
TOP_MODEL   := dv/model
TOP_HARNESS := dv/harness
TOP_TESTS   := dv/tests

MODEL_SRCS := $(TOP_MODEL)/gn_fp.cpp $(TOP_MODEL)/gn_memory.cpp $(TOP_MODEL)/gn_command.cpp \
              $(TOP_MODEL)/gn_gemm.cpp $(TOP_MODEL)/gn_model.cpp \
              $(TOP_MODEL)/gn_collective.cpp $(TOP_MODEL)/gn_model_collective.cpp \
              $(TOP_MODEL)/gn_thermal.cpp $(TOP_MODEL)/gn_counters.cpp \
              $(TOP_MODEL)/gn_vector.cpp $(TOP_MODEL)/gn_model_vector.cpp $(TOP_MODEL)/gn_layer.cpp \
              $(TOP_MODEL)/gn_partition.cpp $(TOP_MODEL)/gn_moe.cpp
MODEL_HDRS := $(wildcard $(TOP_MODEL)/*.h)

# The model relies on IEEE round-to-nearest-even with subnormals, so no
# fast-math and no contraction of multiply and add.
MODEL_CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -ffp-contract=off -fno-fast-math

# Every model program links the same objects, each compiled once
MODEL_OBJ  := $(TOP_BUILD)/model/obj
model_objs  = $(patsubst %.cpp,$(MODEL_OBJ)/%.o,$(notdir $(1)))

# Shared objects are compiled by separate makes at once (test-model beside
# test-py, test-top beside test-top-full), so each is compiled under a lock.
# A make that waited skips the compile when the object has meanwhile become
# newer than every prerequisite.
define locked_compile
@mkdir -p $(dir $@)
@flock $@.lock sh -c 'for p in $^; do [ $@ -nt $$p ] || \
  { echo "$(CXX) $(1) -c -o $@ $<"; exec $(OBJCACHE) $(CXX) $(1) -c -o $@ $<; }; done'
endef

TB_SRCS := $(MODEL_SRCS) $(TOP_MODEL)/gn_attention.cpp $(TOP_HARNESS)/gn_harness.cpp $(TOP_TESTS)/gn_scoreboard.cpp \
           $(TOP_TESTS)/gn_top_tests.cpp
TB_HDRS := $(MODEL_HDRS) $(wildcard $(TOP_HARNESS)/*.h) $(wildcard $(TOP_TESTS)/*.h) \
           $(TOP_TESTS)/gn_thermal_tests.cpp
TB_RTL  := $(wildcard $(RTL_DIR)/*.sv) $(wildcard $(RTL_DIR)/*.f) $(wildcard $(RTL_DIR)/lint/*.vlt) \
           $(TOP_HARNESS)/gn_tb_top.sv $(TOP_HARNESS)/gn_tb.vlt

# The verilated design is built once into a library, so that a change in the
# harness or the tests recompiles only those files. Constructor and settle code
# runs once per test, so it is compiled without optimization to save build time.
TB_VFLAGS := --cc --build --assert -Wno-fatal \
             --x-assign unique --x-initial unique \
             --top-module gn_tb_top --prefix Vgn_tb_top \
             -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

VERILATOR_ROOT_DIR = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
TB_CXXFLAGS = -O1 -std=c++17 -ffp-contract=off -fno-fast-math \
              -I$(TOP_MODEL) -I$(TOP_HARNESS) -I$(TOP_TESTS) \
              -isystem $(VERILATOR_ROOT_DIR)/include -isystem $(VERILATOR_ROOT_DIR)/include/vltstd

# Model features that the testbench turns on for every test, as a comma list
# of k_tiles, chunked_loads, policy_table and moe_legality. The default is
# the set that the RTL builds. A test of an unbuilt feature turns its own on.
TB_FEATURES ?= k_tiles,policy_table,moe_legality

TB_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+11 $(if $(TB_FEATURES),--features $(TB_FEATURES))
TOP_SHARDS  ?= 4
TOP_LOGS    ?= $(TOP_BUILD)/dual/logs

UNIT_TESTS += test-model test-py test-vec-accuracy test-top

.PHONY: test-model test-py test-vec-accuracy test-top perf perf-dual perf-reduce perf-reduce-dual

# ----------------------------------------------------------------------------
# Reference model
# ----------------------------------------------------------------------------

$(MODEL_OBJ)/%.o: $(TOP_MODEL)/%.cpp $(MODEL_HDRS)
	$(call locked_compile,$(MODEL_CXXFLAGS))

$(TOP_BUILD)/model/gn_model_check: $(call model_objs,$(MODEL_SRCS) $(TOP_MODEL)/gn_model_check.cpp)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $^

$(TOP_BUILD)/model/gn_model_dump: $(call model_objs,$(MODEL_SRCS) $(TOP_MODEL)/gn_model_dump.cpp)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $^

$(TOP_BUILD)/model/gn_collective_check: $(call model_objs,$(MODEL_SRCS) $(TOP_MODEL)/gn_collective_check.cpp)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $^

$(TOP_BUILD)/model/gn_thermal_check: $(call model_objs,$(MODEL_SRCS) $(TOP_MODEL)/gn_thermal_check.cpp)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $^

ATTN_MODEL_SRCS := $(TOP_MODEL)/gn_fp.cpp $(TOP_MODEL)/gn_memory.cpp $(TOP_MODEL)/gn_vector.cpp \
                   $(TOP_MODEL)/gn_attention.cpp

$(TOP_BUILD)/model/gn_attn_check: $(call model_objs,$(ATTN_MODEL_SRCS) $(TOP_MODEL)/gn_attn_check.cpp)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $^

$(TOP_BUILD)/model/gn_attn_run: $(call model_objs,$(ATTN_MODEL_SRCS) $(TOP_MODEL)/gn_attn_run.cpp)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $^

PART_MODEL_SRCS := $(MODEL_SRCS)

$(TOP_BUILD)/model/gn_partition_check: $(call model_objs,$(PART_MODEL_SRCS) $(TOP_MODEL)/gn_partition_check.cpp)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $^

test-model: $(TOP_BUILD)/model/gn_model_check $(TOP_BUILD)/model/gn_collective_check \
            $(TOP_BUILD)/model/gn_thermal_check $(TOP_BUILD)/model/gn_attn_check \
            $(TOP_BUILD)/model/gn_partition_check
	$(TOP_BUILD)/model/gn_model_check
	$(TOP_BUILD)/model/gn_collective_check
	$(TOP_BUILD)/model/gn_thermal_check
	$(TOP_BUILD)/model/gn_attn_check
	$(TOP_BUILD)/model/gn_partition_check

# ----------------------------------------------------------------------------
# NumPy and ml-dtypes check of the model
# ----------------------------------------------------------------------------

$(PY_BUILD)/venv/.installed: dv/py/requirements.txt
	@mkdir -p $(PY_BUILD)
	$(PYTHON) -m venv $(PY_BUILD)/venv
	$(PY_BUILD)/venv/bin/pip install --quiet --disable-pip-version-check -r dv/py/requirements.txt
	@touch $@

$(TOP_BUILD)/model/gn_collective_dump: $(call model_objs,$(MODEL_SRCS) $(TOP_MODEL)/gn_collective_dump.cpp)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $^

$(TOP_BUILD)/model/gn_layer_dump: $(call model_objs,$(MODEL_SRCS) $(TOP_MODEL)/gn_layer_dump.cpp)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $^

test-py: $(TOP_BUILD)/model/gn_model_dump $(TOP_BUILD)/model/gn_collective_dump \
         $(TOP_BUILD)/model/gn_attn_run $(TOP_BUILD)/model/gn_layer_dump $(PY_BUILD)/venv/.installed
	$(TOP_BUILD)/model/gn_model_dump > $(PY_BUILD)/model_dump.txt
	$(PY_BUILD)/venv/bin/python dv/py/check_model.py $(PY_BUILD)/model_dump.txt
	$(TOP_BUILD)/model/gn_collective_dump > $(PY_BUILD)/collective_dump.txt
	$(PY_BUILD)/venv/bin/python dv/py/check_collectives.py $(PY_BUILD)/collective_dump.txt
	$(PY_BUILD)/venv/bin/python dv/py/check_attn.py $(TOP_BUILD)/model/gn_attn_run
	$(TOP_BUILD)/model/gn_layer_dump > $(PY_BUILD)/layer_dump.txt
	$(PY_BUILD)/venv/bin/python dv/py/check_layer.py $(PY_BUILD)/layer_dump.txt

# ----------------------------------------------------------------------------
# Vector operators against float64, and the generated tables
# ----------------------------------------------------------------------------

VEC_MODEL_SRCS := $(TOP_MODEL)/gn_fp.cpp $(TOP_MODEL)/gn_memory.cpp $(TOP_MODEL)/gn_vector.cpp \
                  $(TOP_MODEL)/gn_vec_run.cpp

$(TOP_BUILD)/model/gn_vec_run: $(call model_objs,$(VEC_MODEL_SRCS))
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $^

test-vec-accuracy: $(TOP_BUILD)/model/gn_vec_run $(PY_BUILD)/venv/.installed
	$(PY_BUILD)/venv/bin/python scripts/gn_vec_tables.py --check $(TOP_MODEL)/gn_vec_tables.h \
	  --rtl $(RTL_DIR)/gn_vec_tab_pkg.sv
	$(PY_BUILD)/venv/bin/python dv/py/check_vec.py $(TOP_BUILD)/model/gn_vec_run

# ----------------------------------------------------------------------------
# gn_top tests, GnCfgDual and GnCfgFull
# ----------------------------------------------------------------------------

# Both configurations are verilated hierarchically with gn_pu_tile as the
# block (see rtl/gn_top.vlt), so the tile is verilated and compiled once for
# all its instances. A flat build keeps one class for gn_pu and gn_pe but
# still writes the evaluation code of every instance, so a flat GnCfgDual
# compiles each PU twice.
#
# Verilation and compilation run as two steps. Verilator's generated make file
# names the block's two outputs as separate targets of one rule, so a single
# parallel --build verilates the same block twice at once.
#
# Verilator 5.052 skips the library of a parameterized block in the final run
# and verilates the block into the top again, unless a hierarchical parameter
# file is given. An empty one turns the lookup back on.
TOP_HIER_VFLAGS := $(filter-out --build,$(TB_VFLAGS)) --hierarchical
TOP_HIER_INPUTS := $(wildcard $(RTL_DIR)/lint/*.vlt) $(TOP_HARNESS)/gn_tb.vlt $(RTL_DIR)/gn_top.vlt \
                   -f $(RTL_DIR)/gn_top.f $(TOP_HARNESS)/gn_tb_top.sv
TOP_DUAL_PARAMS := $(TOP_BUILD)/dual/gn_hier_params.v

$(TOP_BUILD)/dual/libVgn_tb_top.a: $(TB_RTL) $(RTL_DIR)/gn_top.vlt
	@mkdir -p $(TOP_BUILD)/dual
	@echo "// no parameter declarations" > $(TOP_DUAL_PARAMS)
	$(VERILATOR) $(TOP_HIER_VFLAGS) --Mdir $(TOP_BUILD)/dual --hierarchical-params-file $(TOP_DUAL_PARAMS) \
	  $(TOP_HIER_INPUTS)
	$(MAKE) -C $(TOP_BUILD)/dual -f Vgn_tb_top_hier.mk hier_build OPT_FAST=-O1 OPT_SLOW=-O0

# Both testbenches are compiled one object per source, so that the objects
# build in parallel and through ccache. The model and the scoreboard do not
# see the verilated design, so one set of their objects serves both builds
# and compiles while Verilator runs.
TB_SHARED_SRCS := $(MODEL_SRCS) $(TOP_MODEL)/gn_attention.cpp $(TOP_TESTS)/gn_scoreboard.cpp
TB_SHARED_OBJS := $(patsubst %.cpp,$(TOP_BUILD)/tb/%.o,$(notdir $(TB_SHARED_SRCS)))
TB_CONFIG_SRCS := $(filter-out $(TB_SHARED_SRCS),$(TB_SRCS))
tb_objs         = $(TB_SHARED_OBJS) $(patsubst %.cpp,$(TOP_BUILD)/$(1)/tb/%.o,$(notdir $(TB_CONFIG_SRCS)))

vpath %.cpp $(TOP_MODEL) $(TOP_HARNESS) $(TOP_TESTS)

$(TOP_BUILD)/tb/%.o: %.cpp $(TB_HDRS)
	$(call locked_compile,$(TB_CXXFLAGS))

$(TOP_BUILD)/dual/tb/%.o: %.cpp $(TB_HDRS) $(TOP_BUILD)/dual/libVgn_tb_top.a
	@mkdir -p $(dir $@)
	$(OBJCACHE) $(CXX) $(TB_CXXFLAGS) -I$(TOP_BUILD)/dual -c -o $@ $<

# A hierarchical build leaves one library per block in its own folder.
tb_block_libs = $$(find $(TOP_BUILD)/$(1) -mindepth 2 -maxdepth 2 -name 'lib*.a' ! -path '*/tb/*')

$(TOP_BUILD)/dual/tb/gn_tb: $(call tb_objs,dual) $(TOP_BUILD)/dual/libVgn_tb_top.a
	$(CXX) -o $@ $(call tb_objs,dual) $(TOP_BUILD)/dual/libVgn_tb_top.a $(call tb_block_libs,dual) \
	  $(TOP_BUILD)/dual/libverilated.a -pthread -latomic

# GnCfgFull is verilated hierarchically like GnCfgDual. The build
# records its peak resident memory and wall time, and a wall-clock limit makes
# a stuck build fail instead of running on.
TOP_FULL_SECONDS ?= 3600

TOP_FULL_PARAMS := $(TOP_BUILD)/full/gn_hier_params.v
TOP_FULL_VFLAGS := $(TOP_HIER_VFLAGS) --Mdir $(TOP_BUILD)/full +define+GN_TB_FULL \
                   --hierarchical-params-file $(TOP_FULL_PARAMS)
TOP_FULL_MAKE   := $(MAKE) -C $(TOP_BUILD)/full -f Vgn_tb_top_hier.mk -j 2 hier_build OPT_FAST=-O1 OPT_SLOW=-O0

$(TOP_BUILD)/full/libVgn_tb_top.a: $(TB_RTL) $(RTL_DIR)/gn_top.vlt
	@mkdir -p $(TOP_BUILD)/full
	@echo "// no parameter declarations" > $(TOP_FULL_PARAMS)
	@start=$$(date +%s); \
	/usr/bin/time -v -o $(TOP_BUILD)/full/build_usage.txt timeout $(TOP_FULL_SECONDS) sh -c '\
	  $(VERILATOR) $(TOP_FULL_VFLAGS) $(TOP_HIER_INPUTS) && \
	  $(TOP_FULL_MAKE)'; status=$$?; \
	peak=$$(sed -n 's/.*Maximum resident set size (kbytes): //p' $(TOP_BUILD)/full/build_usage.txt); \
	echo "perf: GnCfgFull hierarchical build exit $$status after $$(( $$(date +%s) - start )) s," \
	  "peak resident $${peak:-unknown} kB in one process, limit $(TOP_FULL_SECONDS) s" \
	  | tee $(TOP_BUILD)/full/build_time.txt; \
	exit $$status

$(TOP_BUILD)/full/tb/%.o: %.cpp $(TB_HDRS) $(TOP_BUILD)/full/libVgn_tb_top.a
	@mkdir -p $(dir $@)
	$(OBJCACHE) $(CXX) $(TB_CXXFLAGS) -I$(TOP_BUILD)/full -DGN_TB_FULL -c -o $@ $<

$(TOP_BUILD)/full/tb/gn_tb: $(call tb_objs,full) $(TOP_BUILD)/full/libVgn_tb_top.a
	$(CXX) -o $@ $(call tb_objs,full) $(TOP_BUILD)/full/libVgn_tb_top.a $(call tb_block_libs,full) \
	  $(TOP_BUILD)/full/libverilated.a -pthread -latomic

test-top: $(TOP_BUILD)/dual/tb/gn_tb
	bash $(TOP_TESTS)/gn_run_shards.sh --queue test-top $(TOP_BUILD)/dual/tb/gn_tb $(TOP_SHARDS) $(TOP_LOGS) \
	  $(TB_RUN_ARGS)

perf-dual: $(TOP_BUILD)/dual/tb/gn_tb
	$(TOP_BUILD)/dual/tb/gn_tb $(TB_RUN_ARGS) --test perf_dual

perf-reduce-dual: $(TOP_BUILD)/dual/tb/gn_tb
	$(TOP_BUILD)/dual/tb/gn_tb $(TB_RUN_ARGS) --test perf_reduce

# The GnCfgFull tests, the projection and reduce targets among them. Under
# make test the cases of dv/tests/regress_only.txt are left out.
TOP_FULL_SHARDS ?= 8
TOP_FULL_LOGS   ?= $(TOP_BUILD)/full/logs

UNIT_TESTS += test-top-full

.PHONY: test-top-full
test-top-full: $(TOP_BUILD)/full/tb/gn_tb
	bash $(TOP_TESTS)/gn_run_shards.sh --queue test-top-full $(TOP_BUILD)/full/tb/gn_tb $(TOP_FULL_SHARDS) \
	  $(TOP_FULL_LOGS) \
	  $(TB_RUN_ARGS)

perf: $(TOP_BUILD)/full/tb/gn_tb
	@cat $(TOP_BUILD)/full/build_time.txt
	@start=$$(date +%s); \
	$(TOP_BUILD)/full/tb/gn_tb $(TB_RUN_ARGS) --test perf; status=$$?; \
	echo "perf: run took $$(( $$(date +%s) - start )) s"; exit $$status

# The reduce target on GnCfgFull alone (it also runs in make test-top-full)
perf-reduce: $(TOP_BUILD)/full/tb/gn_tb
	$(TOP_BUILD)/full/tb/gn_tb $(TB_RUN_ARGS) --test perf_reduce

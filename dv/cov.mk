# ============================================================================
# cov.mk : line and branch coverage of the gn_top tests
# ============================================================================

COV_BUILD    ?= $(BUILD_DIR)/cov
COV_SHARDS   ?= $(JOBS)
COV_EXCLUDE  := dv/cov_exclude.txt
COV_COVER    := $(TOP_HARNESS)/gn_tb_cover.sv
COV_VFLAGS   := $(TB_VFLAGS) --coverage-line --coverage-user --build-jobs $(JOBS)
COV_CXXFLAGS  = $(TB_CXXFLAGS) -DGN_TB_COVERAGE

.PHONY: coverage coverage-report coverage-partial

# ----------------------------------------------------------------------------
# GnCfgDual testbench with coverage counters
# ----------------------------------------------------------------------------

$(COV_BUILD)/libVgn_tb_top.a: $(TB_RTL) $(COV_COVER)
	@mkdir -p $(COV_BUILD)
	$(VERILATOR) $(COV_VFLAGS) --Mdir $(COV_BUILD) \
	  $(wildcard $(RTL_DIR)/lint/*.vlt) $(TOP_HARNESS)/gn_tb.vlt -f $(RTL_DIR)/gn_top.f $(TOP_HARNESS)/gn_tb_top.sv \
	  $(COV_COVER)

COV_OBJS := $(patsubst %.cpp,$(COV_BUILD)/tb/%.o,$(notdir $(TB_SRCS)))

$(COV_BUILD)/tb/%.o: %.cpp $(TB_HDRS) $(COV_BUILD)/libVgn_tb_top.a
	@mkdir -p $(dir $@)
	$(OBJCACHE) $(CXX) $(COV_CXXFLAGS) -I$(COV_BUILD) -c -o $@ $<

$(COV_BUILD)/tb/gn_tb: $(COV_OBJS) $(COV_BUILD)/libVgn_tb_top.a
	$(CXX) -o $@ $(COV_OBJS) $(COV_BUILD)/libVgn_tb_top.a $(COV_BUILD)/libverilated.a -pthread -latomic

# ----------------------------------------------------------------------------
# Test list run, merge and summary
# ----------------------------------------------------------------------------

# Every test writes its own data file (see the harness destructor). Failing
# tests are allowed when dv/known_failures.txt lists them, so the shard script's
# exit status is left to the summary, which fails on a shard without its
# closing line, a missing data file or an unlisted failure.
coverage: $(COV_BUILD)/tb/gn_tb
	@rm -rf $(COV_BUILD)/data $(COV_BUILD)/logs $(COV_BUILD)/annotated
	@mkdir -p $(COV_BUILD)/data
	-/usr/bin/time -f "coverage: test list took %e s" -o $(COV_BUILD)/run_time.txt \
	  bash $(TOP_TESTS)/gn_run_shards.sh $(COV_BUILD)/tb/gn_tb $(COV_SHARDS) $(COV_BUILD)/logs \
	  $(TB_RUN_ARGS) +verilator+coverage+file+$(COV_BUILD)/data/top > $(COV_BUILD)/run.log
	@tail -n 1 $(COV_BUILD)/run.log
	@cat $(COV_BUILD)/run_time.txt
	$(MAKE) --no-print-directory coverage-report

# The summary alone, on the data of the last run
coverage-report:
	$(PYTHON) scripts/gn_cov_summary.py --logs $(COV_BUILD)/logs --shards $(COV_SHARDS) \
	  --data $(COV_BUILD)/data --exclude $(COV_EXCLUDE) --known dv/known_failures.txt --out $(COV_BUILD)

# Totals of a run that was stopped early, printed and then failed
coverage-partial:
	$(PYTHON) scripts/gn_cov_summary.py --partial --logs $(COV_BUILD)/logs --shards $(COV_SHARDS) \
	  --data $(COV_BUILD)/data --exclude $(COV_EXCLUDE) --known dv/known_failures.txt --out $(COV_BUILD)

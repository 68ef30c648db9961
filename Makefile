# ============================================================================
# Makefile : lint, test, elaboration and sign-off targets
# ============================================================================

SHELL      := /bin/bash
RTL_DIR    := rtl
BUILD_DIR  := build
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3
FLOW_HOME  ?= /opt/orfs/flow
STA        ?= sta
JOBS       ?= 2

export TMPDIR ?= /tmp

# Shipped builds: the product top and the two-PU 8x8 layout wrapper, each
# linted and elaborated whole. Verilator reads the PU tile of a top once for
# all its instances, because a flat read of the 16-PU top does not fit in the
# memory of a shared host. Yosys elaborates each block of a top once for all
# its instances. The PE and the vector lane have no path from an input to an
# output without a flop, so no loop can pass through them. The layout top
# keeps its tiles in the top module, so that a loop through a tile boundary
# is seen there.
TOP_LIST    := $(RTL_DIR)/gn_top.f
TOP_HIER    := $(RTL_DIR)/gn_top.vlt
LINT_TOPS   := gn_top gn_top_layout
VLINT_TOPS  := gn_top gn_top_layout
ELAB_TOPS   := gn_top gn_top_layout
ELAB_LEAVES := gn_pe gn_vec_lane
ELAB_BLOCKS_gn_top        := gn_pu_tile $(ELAB_LEAVES)
ELAB_BLOCKS_gn_top_layout := $(ELAB_LEAVES)
LAYOUT_WRAP := syn/gn_top_layout.sv
RAM_BB      := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_*.sv)

UNIT_TESTS     :=
FORMAL_TARGETS :=
MODEL_TARGETS  :=

-include dv/unit/*/unit.mk
-include dv/top.mk
-include dv/cov.mk
-include model/*/model.mk
-include dv/gate/gate.mk

# Cases that fail against the specification's bound stay in the suite
UNIT_TESTS += test-pu-known

# Mutant rows marked proved are checked equivalent to the design
UNIT_TESTS += mutants-prove

.PHONY: all lint lint-verilator lint-slang test regress regress-tests elab model formal \
        mutants mutants-run mutants-prove synth clean $(UNIT_TESTS)

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

lint: lint-verilator lint-slang

lint-verilator: $(addprefix vlint-,$(VLINT_TOPS))

# A flat --lint-only run of the 16-PU top passed 11 GB before it was stopped,
# so gn_top is verilated with -Wall hierarchically instead, without compiling
# the C++. Every module is still checked, the tile once for all sixteen. The
# empty parameter file works around the block lookup of Verilator 5.052 (see
# dv/top.mk).
vlint-gn_top:
	@rm -rf $(BUILD_DIR)/lint/gn_top
	@mkdir -p $(BUILD_DIR)/lint/gn_top
	@echo "// no parameter declarations" > $(BUILD_DIR)/lint/gn_top/params.v
	@echo "verilator -Wall: gn_top, hierarchical"
	@$(VERILATOR) --cc -Wall --timing --hierarchical \
	  --hierarchical-params-file $(BUILD_DIR)/lint/gn_top/params.v -f $(TOP_LIST) $(LAYOUT_WRAP) \
	  $(wildcard $(RTL_DIR)/lint/*.vlt) $(TOP_HIER) --top-module gn_top --Mdir $(BUILD_DIR)/lint/gn_top
	@echo "verilator -Wall: gn_top clean"

vlint-%:
	@mkdir -p $(BUILD_DIR)/lint/$*
	@echo "verilator -Wall: $*"
	@$(VERILATOR) --lint-only -Wall --timing -f $(TOP_LIST) $(LAYOUT_WRAP) \
	  $(wildcard $(RTL_DIR)/lint/*.vlt) --top-module $* --Mdir $(BUILD_DIR)/lint/$*
	@echo "verilator -Wall: $* clean"

# slang runs with -Weverything, and every warning must match a line of the
# waiver list, each with its reason (scripts/lint_slang.py). Two groups are
# turned off: unused names, because the packages declare constants for every
# unit and signals left unread on purpose are named unused_*, and sign
# conversion, because int loop counters are compared with int unsigned bounds
# below 2^31. The second run reads the synthesis view with the RAM macros.
SLANG_WAIVERS := $(RTL_DIR)/lint/slang_waivers.tsv

lint-slang:
	@$(PYTHON) scripts/lint_slang.py $(SLANG_WAIVERS) $(BUILD_DIR)/lint $(LINT_TOPS) -- \
	  $(SLANG) -f $(TOP_LIST) $(LAYOUT_WRAP) -Weverything -Wno-unused -Wno-sign-conversion \
	  --error-limit 50
	@for top in $(LINT_TOPS); do \
	  echo "slang: $$top, synthesis view"; \
	  $(SLANG) -f $(TOP_LIST) $(LAYOUT_WRAP) --top $$top -DSYNTHESIS \
	    $(RAM_BB) -q || exit 1; \
	done

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

# Every make that the test runner starts draws its jobs from one jobserver,
# the caller's under make -jN or else one of JOBS slots, so the Verilator C++
# compiles of all builds and the test runs share the machine. Verilator joins
# that jobserver only when it is given no -j or --build-jobs of its own.
export JOBS

# ccache keeps its objects under the build folder, not in HOME. The base
# folder makes the paths relative, so that a mutant copy under build/mutants
# hits the objects of the main build.
ifeq ($(origin OBJCACHE),undefined)
OBJCACHE := $(shell command -v ccache >/dev/null 2>&1 && echo ccache)
endif
export OBJCACHE
export CCACHE_DIR        ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_BASEDIR    ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

# Longest targets first, so that their builds start at once
TEST_FIRST := test-top-full test-top test-pu test-array test-mem test-vec

TEST_ORDER = $(filter $(UNIT_TESTS),$(TEST_FIRST)) $(filter-out $(TEST_FIRST),$(UNIT_TESTS))

# With MUTANTS=ci (as CI calls it) every row of the mutant table joins the
# same job pool (mutants-run). The rows start once the unit tests have
# finished, and run beside the gn_top tests.
MUTANTS      ?=
MUTANT_AFTER := test-pu test-array test-mem test-vec test-ctl test-dma test-link test-therm
empty :=
space := $(empty) $(empty)
TEST_MUTANTS  = $(if $(filter ci,$(MUTANTS)),mutants-run@$(subst $(space),+,$(MUTANT_AFTER)))

test:
	+@$(PYTHON) scripts/run_tests.py $(TEST_ORDER) $(TEST_MUTANTS)

# make test runs the CI set. make regress adds lint, elaboration, the cases
# of dv/tests/regress_only.txt (SUITE=regress), the targets of REGRESS_TESTS
# and every mutant row.
SUITE ?= ci
export SUITE

# perf-dual reuses the GnCfgDual build of test-top, so it waits for it
REGRESS_TESTS += perf-dual@test-top

regress: lint elab regress-tests

regress-tests:
	+@SUITE=regress $(PYTHON) scripts/run_tests.py $(TEST_ORDER) \
	  mutants-run@$(subst $(space),+,$(MUTANT_AFTER)) $(REGRESS_TESTS)

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------

elab: $(addprefix elab-,$(ELAB_TOPS))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "yosys elab: $*"
	@ELAB_TOP=$* ELAB_BLOCKS="$(ELAB_BLOCKS_$*)" ELAB_LEAVES="$(ELAB_LEAVES)" ELAB_FILES="-f $(TOP_LIST) $(LAYOUT_WRAP) $(RAM_BB)" \
	  $(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -c scripts/elab.tcl
	@echo "yosys elab: $* clean"

# ----------------------------------------------------------------------------
# Protocol models, proofs and mutants
# ----------------------------------------------------------------------------

model: $(MODEL_TARGETS)

formal: $(FORMAL_TARGETS)

# The mutant runner reads the RTL with pyslang to place the faults, so it
# runs in a venv of its own under the build folder
MUTANT_VENV := $(BUILD_DIR)/mutants/venv

$(MUTANT_VENV)/.installed: dv/mutants/requirements.txt
	@mkdir -p $(dir $@)
	$(PYTHON) -m venv $(MUTANT_VENV)
	$(MUTANT_VENV)/bin/pip install --quiet --disable-pip-version-check -r dv/mutants/requirements.txt
	@touch $@

mutants: $(MUTANT_VENV)/.installed
	+@$(MUTANT_VENV)/bin/python scripts/mutants.py run --all

mutants-run: $(MUTANT_VENV)/.installed
	+@$(MUTANT_VENV)/bin/python scripts/mutants.py run --all

# Equivalence proofs of the rows marked proved (test plan, section 7.1).
# MUTPROVE_IDS checks other rows, whatever their ci column.
MUTPROVE_IDS ?=

mutants-prove:
	@$(PYTHON) scripts/mutprove.py $(if $(MUTPROVE_IDS),--ids $(MUTPROVE_IDS))

# ----------------------------------------------------------------------------
# Synthesis and timing (outside CI)
# ----------------------------------------------------------------------------

# One flow run at a time. Slang keeps one module per instance, so the PE, the
# array, the vector lane, the special-function units, the arithmetic units of
# the activation unit, the buffers, the sequencer's large units, the DMA and
# the large VECTOR units are built once and timed in their parents through
# models, and a build comes after the builds whose models it reads. Each flow
# step is stopped after SYN_TIMEOUT seconds, and a stopped step fails.
SYN_BUILDS  := pe lane dot2 fmul fma fadd wmul sfu rsqrt array top top_reset link coll topk \
               bankbuf abuf seq_feed seq_collect seq_epi dma vec_rsp vec_out vec_rot vec_act \
               vec_row_acc vec_row_tree vec_row_soft vec_row pu_vec tile
SYN_DIR      = $(CURDIR)/$(BUILD_DIR)/syn/$*
SYN_FLOW     = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
                 DESIGN_CONFIG=$(CURDIR)/syn/$*/config.mk WORK_HOME=$(SYN_DIR) \
                 NUM_CORES=$(JOBS)
SYN_TIMEOUT ?= 3600
SYN_TIME     = /usr/bin/time -v -o $(SYN_DIR)/$(1).time timeout --kill-after=60 $(SYN_TIMEOUT)

synth:
	@failed=""; \
	for build in $(SYN_BUILDS); do \
	  $(MAKE) --no-print-directory synth-$$build || failed="$$failed $$build"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth failed:$$failed"; exit 1; fi

synth-%:
	@mkdir -p $(SYN_DIR)
	@echo "synth: $* (logs in $(SYN_DIR))"
	@rm -f $(SYN_DIR)/synth.time
	@$(call SYN_TIME,synth) $(SYN_FLOW) do-yosys-canonicalize do-yosys \
	  > $(SYN_DIR)/synth.log 2>&1 || { $(MAKE) --no-print-directory syn-usage-$*; exit 1; }
	@$(MAKE) --no-print-directory sta-$*

# Timing only, on the netlist of the last synth-% run. A build fails on a
# path from an input port to an output port, on a failed reset check, and on
# a report without its port path or reset sections.
sta-%:
	@rm -f $(SYN_DIR)/sta.time $(SYN_DIR)/reports/asap7/*/base/gn_sta.txt
	@$(call SYN_TIME,sta) $(SYN_FLOW) run OPENROAD_EXE=$(STA) \
	  RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=gn_sta > $(SYN_DIR)/sta.log 2>&1 || \
	  { tail -5 $(SYN_DIR)/sta.log; $(MAKE) --no-print-directory syn-usage-$*; exit 1; }
	@report=$$(ls $(SYN_DIR)/reports/asap7/*/base/gn_sta.txt) && cat $$report && \
	  units=$$(grep -c '=' <(tr ' ' '\n' <<< "$$($(SYN_FLOW) -s print-GN_STA_UNITS)")) && \
	  awk -v units=$$units ' \
	    NR == 1 { next } \
	    !section && /^port_paths +[0-9]+$$/ { section = 1; expected = $$2; next } \
	    !section && /^[a-z_]+ +-?[0-9]+\.[0-9] +[0-9]+ +[0-9]+ +[0-9]+ +[0-9]+ +[0-9]+  .+ -> .+, [0-9]+$$/ { \
	      rows++; next } \
	    section == 1 && /^port_path +[^ ]+  .+ -> .+, [0-9]+$$/ { paths++; next } \
	    section == 1 && /^reset_checks +[0-9]+$$/ { section = 2; resets = $$2; next } \
	    section == 2 && /^reset_check +[a-z]+ +(-?[0-9]+\.[0-9]|-) +[0-9]+ +[0-9]+  .+$$/ { \
	      kinds[$$2]++; reset_rows++; \
	      if ($$2 ~ /^(recovery|removal)$$/ && $$4 == 0) { print "no " $$2 " check"; reset_bad = 1 } \
	      if ($$5 > 0) { print "FAIL: reset " $$2 " on " $$5 " of " $$4 " endpoints"; reset_bad = 1 } \
	      next } \
	    { print "unparsed: " $$0; bad = 1; exit } \
	    END { if (bad) exit 1; \
	          if (rows != units + 1) { print "expected " units + 1 " unit rows"; exit 1 } \
	          if (!section) { print "no port path section"; exit 1 } \
	          if (paths != expected) { print "expected " expected " port paths"; exit 1 } \
	          if (section < 2) { print "no reset check section"; exit 1 } \
	          split("recovery removal gated untimed entry", names, " "); \
	          for (i = 1; i <= 5; i++) if (kinds[names[i]] != 1) { print "expected one reset " names[i] " row"; exit 1 } \
	          if (reset_rows != resets || resets != 5) { print "expected 5 reset rows"; exit 1 } \
	          if (expected > 0) { print "FAIL: " expected " paths from an input to an output" } \
	          if (expected > 0 || reset_bad) exit 1 }' \
	    $$report || { $(MAKE) --no-print-directory syn-usage-$*; exit 1; }
	@$(MAKE) --no-print-directory syn-usage-$*

# Wall clock and peak resident memory of the largest process of each step
syn-usage-%:
	@for step in synth sta; do \
	  [ -f $(SYN_DIR)/$$step.time ] || continue; \
	  awk -v step=$$step -F': ' \
	    '/Elapsed \(wall clock\)/ { time = $$2 } /Maximum resident set size/ { mem = $$2 } \
	     /Command exited with non-zero status/ { status = $$0 } \
	     END { if (time == "" || mem == "") exit 1; \
	           printf "%s: %s elapsed, %.1f GB peak%s\n", step, time, mem / 1048576, \
	             status == "" ? "" : ", " status }' \
	    $(SYN_DIR)/$$step.time || exit 1; \
	done

# ----------------------------------------------------------------------------
# Layout (outside CI)
# ----------------------------------------------------------------------------

# The two-PU 8x8 build is laid out unit by unit with syn/pnr/config.mk and
# syn/pnr/constraint.sdc. A unit is a module of the layout top, laid out
# once for all its instances, with every module below it that is not a unit
# itself. Its child units are cut out and their pins become its ports.
# pnr-hier elaborates the layout top once and checks that every module
# belongs to a unit. Each parameterization of a unit is laid out once, the
# second and later ones as <unit>__v<n> (build/pnr/hier/layouts.txt). Units are
# listed smallest first. The floating-point units of the vector core are
# units of their own where their parent is too large to be laid out whole,
# and stay inside the units of PNR_WHOLE.
PNR_TOP      := gn_top_layout
PNR_UNITS    := gn_pe gn_vec_rsqrt gn_vec_dot2 gn_vec_sfu gn_vec_lane \
                gn_link_credit gn_thermal gn_irq gn_vec_fadd gn_vec_fmul gn_vec_wmul \
                gn_vec_fma gn_pu_coll_walk gn_cmd_sem gn_errlog gn_link_stage gn_link_inbuf \
                gn_pu_vec_out gn_dma_agen gn_cmd_retire gn_cmd_coll gn_cmd_eng gn_perf \
                gn_pu_gather gn_pu_coll_wr gn_pu_coll_slot gn_dma_coll gn_dma_wr gn_dma_rd_port \
                gn_pu_vec_row_norm gn_pu_vec_row_acc gn_pu_vec_rsp gn_dist gn_regs gn_cmd_fetch \
                gn_cmd gn_seq_ctl gn_seq_feed gn_seq_collect gn_seq_epi gn_pu_coll \
                gn_link gn_pu_vec_row_tree gn_pu_vec_row_soft gn_pu_vec_rot gn_pu_array \
                gn_wfifo gn_ring gn_abuf gn_accbuf gn_pu_vec_act gn_pu_vec_pass gn_pu_vec_row \
                gn_ctl gn_pu_tile gn_top_layout
PNR_WHOLE    := gn_vec_sfu gn_vec_lane
PNR_MACROS   := fakeram7_64x256 fakeram7_256x256 fakeram7_256x32
PNR_FILES    := $(shell grep -hv '^-f' $(RTL_DIR)/gn_pkg.f $(TOP_LIST) | awk '!seen[$$0]++') \
                $(LAYOUT_WRAP) $(foreach m,$(PNR_MACROS),$(FLOW_HOME)/platforms/asap7/verilog/$(m).sv)
PNR_DIR      := $(CURDIR)/$(BUILD_DIR)/pnr
PNR_HIER     := $(PNR_DIR)/hier
PNR_JOBS     ?= 4
PNR_TIMEOUT  ?= 14400
PNR_STEPS    := unit do-yosys do-1_synth do-floorplan do-place do-cts do-route do-finish
PNR_FLOW      = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
                  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk PNR_UNIT=$* \
                  WORK_HOME=$(PNR_DIR)/$* PNR_HIER_DIR=$(PNR_HIER) NUM_CORES=$(PNR_JOBS)
PNR_TIME      = /usr/bin/time -v -o $(PNR_DIR)/$*/$(1).time timeout --kill-after=60 $(PNR_TIMEOUT)

.PHONY: pnr pnr-hier pnr-summary

# Every unit is run, failed or not, and the summary has one row per unit
pnr: pnr-hier
	@failed=""; \
	for unit in $$(cat $(PNR_HIER)/layouts.txt); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory pnr-summary; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

pnr-hier: $(PNR_HIER)/units.txt

$(PNR_HIER)/design.rtlil: $(PNR_FILES) syn/pnr/hier.tcl
	@mkdir -p $(PNR_HIER)
	@echo "pnr: elaborating $(PNR_TOP) (log in $(PNR_HIER))"
	@PNR_TOP=$(PNR_TOP) PNR_MACROS="$(PNR_MACROS)" PNR_FILES="$(abspath $(PNR_FILES))" \
	  PNR_HIER_DIR=$(PNR_HIER) /usr/bin/time -v -o $(PNR_HIER)/hier.time \
	  timeout --kill-after=60 $(PNR_TIMEOUT) $(YOSYS) -q -l $(PNR_HIER)/hier.log -c syn/pnr/hier.tcl

$(PNR_HIER)/units.txt: $(PNR_HIER)/design.rtlil syn/pnr/units.py Makefile
	@rm -f $@
	@$(PYTHON) syn/pnr/units.py $< $(PNR_TOP) $(PNR_HIER) $(PNR_UNITS) \
	  --whole $(PNR_WHOLE) > $(PNR_HIER)/units.log || \
	  { cat $(PNR_HIER)/units.log; rm -f $@; exit 1; }
	@grep -q . $@

# One unit, from the flow's canonical RTLIL to the final report. Each step
# is stopped after PNR_TIMEOUT seconds, and a stopped step fails. The
# netlist checks of the block hook in through PNR_NETLIST_CHECK, a make
# target that is given the unit's final netlist.
PNR_NETLIST_CHECK ?=

pnr-%: $(PNR_HIER)/units.txt
	@echo "pnr: $* (logs in $(PNR_DIR)/$*)"
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	@for step in $(PNR_STEPS); do \
	  if [ $$step = unit ]; then \
	    args="run-yosys RUN_YOSYS_ARGS=-c$(CURDIR)/syn/pnr/unit.tcl"; \
	  else \
	    args=$$step; \
	  fi; \
	  $(call PNR_TIME,$$step) $(PNR_FLOW) $$args > $(PNR_DIR)/$*/$$step.log 2>&1 || \
	    { echo "pnr: $* stopped in $$step"; tail -5 $(PNR_DIR)/$*/$$step.log; break; }; \
	done
	@status=0; \
	bash syn/pnr/check.sh $* $(PNR_DIR)/$* $(PNR_STEPS) || status=1; \
	$(if $(PNR_NETLIST_CHECK),$(MAKE) --no-print-directory $(PNR_NETLIST_CHECK) PNR_UNIT=$* \
	  PNR_NETLIST=$(PNR_DIR)/$*/results/asap7/$*/base/6_final.v || \
	  { echo "  FAIL: netlist check $(PNR_NETLIST_CHECK)" | tee -a $(PNR_DIR)/$*/summary.txt; status=1; }; ) \
	exit $$status

# Summary of the last run of every unit, from the rows of check.sh
pnr-summary:
	@bash syn/pnr/check.sh --header
	@for unit in $$(cat $(PNR_HIER)/layouts.txt); do \
	  cat $(PNR_DIR)/$$unit/summary.txt 2>/dev/null || printf '%-22s not run\n' $$unit; \
	done

clean:
	rm -rf $(BUILD_DIR)

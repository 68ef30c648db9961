# ============================================================================
# gate.mk : reset and top-level checks on synthesized netlists
# ============================================================================

GATE_DIR   := dv/gate
GATE_BUILD := $(BUILD_DIR)/gate

.PHONY: gate-reset gate-reset-units gate-ctl-netlist test-gate

# ----------------------------------------------------------------------------
# Reset from X
# ----------------------------------------------------------------------------

# make gate-reset GATE_NETLIST=<netlist> GATE_TOP=<module> checks one netlist
# against the ports of its module in the RTL. GATE_RTL adds sources, for
# example a wrapper that sets the parameters of a unit.
GATE_STDCELL := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MODELS   = $(wildcard $(GATE_STDCELL)/*RVT*.v) $(GATE_STDCELL)/empty.v $(wildcard $(GATE_DIR)/models/*.v)
GATE_RTL     ?=
GATE_WORK    ?= $(GATE_BUILD)/reset/$(GATE_TOP)

gate-reset:
	@[ -n "$(GATE_NETLIST)" ] && [ -n "$(GATE_TOP)" ] || \
	  { echo "gate-reset: FAIL: GATE_NETLIST and GATE_TOP must be given"; exit 1; }
	@[ -n "$(wildcard $(GATE_STDCELL)/*RVT*.v)" ] || \
	  { echo "gate-reset: FAIL: no cell models in $(GATE_STDCELL)"; exit 1; }
	@$(PYTHON) $(GATE_DIR)/gn_gate_reset.py --netlist $(GATE_NETLIST) --top $(GATE_TOP) \
	  --rtl $(RTL_DIR)/gn_pkg.f $(TOP_LIST) $(LAYOUT_WRAP) $(GATE_RTL) --models $(GATE_MODELS) \
	  --work $(GATE_WORK) --slang $(SLANG)

# Hand-written netlists whose outcome is known, so that the check is seen to
# fail on each of its causes
UNIT_TESTS += test-gate

test-gate:
	@[ -n "$(wildcard $(GATE_STDCELL)/*RVT*.v)" ] || { echo "FAIL test-gate (no cell models)"; exit 1; }
	@$(PYTHON) $(GATE_DIR)/gn_gate_selftest.py $(GATE_BUILD)/selftest $(GATE_MODELS)

# The netlists of the synthesis builds, each as left by its last synth-% run
GATE_UNITS ?= pe lane rsqrt sfu vec_out vec_rsp topk top

gate-reset-%:
	@mkdir -p $(GATE_BUILD)
	@netlist=$$(ls $(BUILD_DIR)/syn/$*/results/asap7/*/base/1_2_yosys.v 2>/dev/null) && \
	  [ $$(wc -w <<< "$$netlist") -eq 1 ] || { echo "gate-reset: FAIL: no netlist of synth-$*"; exit 1; }; \
	  top=$$(basename $$(dirname $$(dirname $$netlist))); \
	  $(MAKE) --no-print-directory gate-reset GATE_NETLIST=$$netlist GATE_TOP=$$top \
	    GATE_WORK=$(GATE_BUILD)/reset/$* > $(GATE_BUILD)/reset-$*.log 2>&1; status=$$?; \
	  grep -v '^gate-reset:   ' $(GATE_BUILD)/reset-$*.log; exit $$status

gate-reset-units:
	@failed=""; \
	for unit in $(GATE_UNITS); do \
	  $(MAKE) --no-print-directory gate-reset-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "gate-reset failed:$$failed"; exit 1; fi

# ----------------------------------------------------------------------------
# gn_ctl of GnCfgDual for the top-level netlist test
# ----------------------------------------------------------------------------

# The shipped synth-top build takes gn_ctl at GnCfgFull, whose ports do not
# fit the two-PU testbench, so the control of the test build is synthesized
# on its own with the same flow settings.
GATE_CTL_SYN := $(CURDIR)/$(GATE_BUILD)/syn/ctl
GATE_CTL_NET := $(GATE_CTL_SYN)/results/asap7/gn_gate_ctl/base/1_2_yosys.v

gate-ctl-netlist: $(GATE_CTL_NET)

$(GATE_CTL_NET): $(TB_RTL) $(GATE_DIR)/gn_gate_ctl.sv $(GATE_DIR)/ctl_config.mk $(GATE_DIR)/ctl_constraint.sdc
	@mkdir -p $(GATE_CTL_SYN)
	@echo "gate: synthesizing gn_gate_ctl (log in $(GATE_CTL_SYN)/synth.log)"
	@/usr/bin/time -v -o $(GATE_CTL_SYN)/synth.time timeout --kill-after=60 $(SYN_TIMEOUT) \
	  $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/$(GATE_DIR)/ctl_config.mk \
	  WORK_HOME=$(GATE_CTL_SYN) NUM_CORES=$(JOBS) do-yosys-canonicalize do-yosys \
	  > $(GATE_CTL_SYN)/synth.log 2>&1 || { tail -5 $(GATE_CTL_SYN)/synth.log; exit 1; }
	@awk -F': ' '/Elapsed \(wall clock\)/ { t = $$2 } /Maximum resident set size/ { m = $$2 } \
	  END { printf "gate: gn_gate_ctl synthesized in %s, %.1f GB peak\n", t, m / 1048576 }' $(GATE_CTL_SYN)/synth.time

# ----------------------------------------------------------------------------
# One top-level test with the gn_ctl netlist
# ----------------------------------------------------------------------------

# The GnCfgDual testbench of test-top is built again with the synthesized
# gn_ctl in place of its RTL (dv/gate/swap/gn_ctl.sv), its cells replaced by
# Yosys with their Liberty functions. The PU tiles stay RTL.
GATE_TOP_BUILD := $(TOP_BUILD)/gate
GATE_CTL_CELLS  := $(GATE_TOP_BUILD)/gn_gate_ctl_cells.v
GATE_LIB_DIR   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBS       = $(foreach group,AO INVBUF OA SEQ SIMPLE,$(wildcard $(GATE_LIB_DIR)/asap7sc7p5t_$(group)_RVT_TT_nldm_*.lib*))
GATE_MACROS    := $(wildcard $(GATE_DIR)/models/*.v)
GATE_TEST      ?= gemv_int8_os
GATE_SECONDS   ?= 7200

$(GATE_CTL_CELLS): $(GATE_CTL_NET) $(GATE_DIR)/gn_gate_cells.tcl $(GATE_MACROS)
	@mkdir -p $(GATE_TOP_BUILD)
	@[ $(words $(GATE_LIBS)) -eq 5 ] || { echo "gate: expected 5 Liberty files, found $(GATE_LIBS)"; exit 1; }
	GATE_LIBS="$(GATE_LIBS)" GATE_MACROS="$(GATE_MACROS)" GATE_NETLIST=$(GATE_CTL_NET) GATE_TOP=gn_gate_ctl \
	  GATE_OUT=$@ $(YOSYS) -q -l $(GATE_TOP_BUILD)/cells.log -c $(GATE_DIR)/gn_gate_cells.tcl

GATE_TOP_LIST   := $(GATE_TOP_BUILD)/gn_top_gate.f
GATE_TOP_PARAMS := $(GATE_TOP_BUILD)/gn_hier_params.v
GATE_TOP_INPUTS := $(wildcard $(RTL_DIR)/lint/*.vlt) $(TOP_HARNESS)/gn_tb.vlt $(RTL_DIR)/gn_top.vlt \
                   -f $(GATE_TOP_LIST) $(TOP_HARNESS)/gn_tb_top.sv

$(GATE_TOP_BUILD)/libVgn_tb_top.a: $(TB_RTL) $(GATE_CTL_CELLS) $(GATE_DIR)/swap/gn_ctl.sv
	@mkdir -p $(GATE_TOP_BUILD)
	@echo "// no parameter declarations" > $(GATE_TOP_PARAMS)
	@grep -v '^$(RTL_DIR)/gn_ctl.sv$$' $(TOP_LIST) > $(GATE_TOP_LIST)
	@echo "$(GATE_DIR)/swap/gn_ctl.sv $(GATE_CTL_CELLS) $(GATE_MACROS)" | tr ' ' '\n' >> $(GATE_TOP_LIST)
	@start=$$(date +%s); \
	/usr/bin/time -v -o $(GATE_TOP_BUILD)/build_usage.txt timeout $(GATE_SECONDS) sh -c '\
	  $(VERILATOR) $(TOP_HIER_VFLAGS) --Mdir $(GATE_TOP_BUILD) --hierarchical-params-file $(GATE_TOP_PARAMS) \
	    $(GATE_TOP_INPUTS) && \
	  $(MAKE) -C $(GATE_TOP_BUILD) -f Vgn_tb_top_hier.mk hier_build OPT_FAST=-O1 OPT_SLOW=-O0'; status=$$?; \
	peak=$$(sed -n 's/.*Maximum resident set size (kbytes): //p' $(GATE_TOP_BUILD)/build_usage.txt); \
	echo "gate: netlist testbench build exit $$status after $$(( $$(date +%s) - start )) s," \
	  "peak resident $${peak:-unknown} kB in one process" | tee $(GATE_TOP_BUILD)/build_time.txt; \
	exit $$status

$(GATE_TOP_BUILD)/tb/%.o: %.cpp $(TB_HDRS) $(GATE_TOP_BUILD)/libVgn_tb_top.a
	@mkdir -p $(dir $@)
	$(OBJCACHE) $(CXX) $(TB_CXXFLAGS) -I$(GATE_TOP_BUILD) -c -o $@ $<

$(GATE_TOP_BUILD)/tb/gn_tb: $(call tb_objs,gate) $(GATE_TOP_BUILD)/libVgn_tb_top.a
	$(CXX) -o $@ $(call tb_objs,gate) $(GATE_TOP_BUILD)/libVgn_tb_top.a $(call tb_block_libs,gate) \
	  $(GATE_TOP_BUILD)/libverilated.a -pthread -latomic

.PHONY: gate-top
gate-top: $(GATE_TOP_BUILD)/tb/gn_tb
	@/usr/bin/time -v -o $(GATE_TOP_BUILD)/run_usage.txt $(GATE_TOP_BUILD)/tb/gn_tb $(TB_RUN_ARGS) \
	  --test $(GATE_TEST) 2>&1 | tee $(GATE_TOP_BUILD)/run.log; status=$${PIPESTATUS[0]}; \
	awk -F': ' '/Elapsed \(wall clock\)/ { t = $$2 } /Maximum resident set size/ { m = $$2 } \
	  END { printf "gate: %s on the gn_ctl netlist ran %s, %.1f GB peak\n", "$(GATE_TEST)", t, m / 1048576 }' \
	  $(GATE_TOP_BUILD)/run_usage.txt; exit $$status

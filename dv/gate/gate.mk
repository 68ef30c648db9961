# ============================================================================
# gate.mk : reset and top-level checks on synthesized netlists
# ============================================================================

GATE_DIR   := dv/gate
GATE_BUILD := $(BUILD_DIR)/gate

.PHONY: gate-reset gate-reset-units gate-ctl-netlist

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

# The netlists of the synthesis builds, each as left by its last synth-% run
GATE_UNITS ?= pe lane rsqrt sfu vec_out vec_rsp topk top

gate-reset-%:
	@netlist=$$(ls $(BUILD_DIR)/syn/$*/results/asap7/*/base/1_2_yosys.v 2>/dev/null) && \
	  [ $$(wc -w <<< "$$netlist") -eq 1 ] || { echo "gate-reset: FAIL: no netlist of synth-$*"; exit 1; }; \
	  top=$$(basename $$(dirname $$(dirname $$netlist))); \
	  $(MAKE) --no-print-directory gate-reset GATE_NETLIST=$$netlist GATE_TOP=$$top \
	    GATE_WORK=$(GATE_BUILD)/reset/$* > $(GATE_BUILD)/reset-$*.log 2>&1; status=$$?; \
	  grep -v '^gate-reset:   ' $(GATE_BUILD)/reset-$*.log; exit $$status

gate-reset-units:
	@mkdir -p $(GATE_BUILD)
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

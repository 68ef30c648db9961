#!/usr/bin/env python3
# ============================================================================
# gn_gate_selftest.py : cases of the netlist reset check
# ============================================================================
"""Run gn_gate_reset.py on hand-written netlists whose outcome is known and
check that each passes or fails for its own reason."""

import os
import subprocess
import sys

CASES_DIR = "dv/tests/cases/gate"

# name, netlist, top, RTL sources, expected result, text the output must hold
CASES = [
    ("reset", "probe_reset.v", "gn_gate_probe", ["gn_gate_probe.sv"],
     0, "PASS gn_gate_probe: 1 control leaves known"),
    ("noreset", "probe_noreset.v", "gn_gate_probe", ["gn_gate_probe.sv"],
     1, "FAIL: out_valid_o = x in cycle 0 after release"),
    ("nomodel", "probe_nomodel.v", "gn_gate_probe", ["gn_gate_probe.sv"],
     1, "FAIL: iverilog exit"),
    ("narrow", "probe_narrow.v", "gn_gate_probe", ["gn_gate_probe.sv"],
     1, "port out_data_o is output [1] in the netlist, output [2] in the RTL"),
    ("unclassed", "probe_blob.v", "gn_gate_probe_blob", ["gn_gate_probe_blob.sv"],
     1, "output out_blob_o has no class (word 'blob')"),
    ("loud", "probe_apb_loud.v", "gn_gate_probe_apb", ["../../../../rtl/gn_pkg.sv", "gn_gate_probe_apb.sv"],
     1, "FAIL: apb_rsp_o.pready = 1 in reset cycle 0"),
    ("no_netlist", "probe_missing.v", "gn_gate_probe", ["gn_gate_probe.sv"],
     1, "FAIL: no netlist"),
]


def main():
    work, models = sys.argv[1], sys.argv[2:]
    passed = failed = 0
    for name, netlist, top, sources, status, text in CASES:
        command = [sys.executable, "dv/gate/gn_gate_reset.py", "--netlist", os.path.join(CASES_DIR, netlist),
                   "--top", top, "--rtl"] + [os.path.normpath(os.path.join(CASES_DIR, s)) for s in sources] + \
                  ["--work", os.path.join(work, name), "--idle-cycles", "20", "--models"] + models
        result = subprocess.run(command, capture_output=True, text=True)
        output = result.stdout + result.stderr
        if (result.returncode != 0) == bool(status) and text in output:
            print(f"PASS {name}")
            passed += 1
        else:
            print(f"FAIL {name} (exit {result.returncode}, expected '{text}')")
            print(output.rstrip())
            failed += 1
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

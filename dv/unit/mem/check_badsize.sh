#!/usr/bin/env bash
# ============================================================================
# check_badsize.sh : unsupported SRAM sizes must fail elaboration
# ============================================================================

set -u

verilator_bin=${VERILATOR:-verilator}
log_dir=${1:?log directory}
mkdir -p "$log_dir"
passed=0
failed=0

expect_refusal() {
  local name=$1
  shift
  if "$@" >"$log_dir/$name.log" 2>&1; then
    echo "FAIL: $name elaborated an unsupported size"
    failed=$((failed + 1))
  elif grep -q "no fakeram7 macro of 100 x 40" "$log_dir/$name.log"; then
    passed=$((passed + 1))
  else
    echo "FAIL: $name failed without the size error, see $log_dir/$name.log"
    failed=$((failed + 1))
  fi
}

for tool in "$verilator_bin" slang; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL: $tool not found"
    failed=$((failed + 1))
  fi
done

sources=(rtl/gn_sram_1rw.sv dv/unit/mem/gn_mem_badsize_tb.sv)
expect_refusal verilator_sim "$verilator_bin" --lint-only --top-module gn_mem_badsize_tb "${sources[@]}"
expect_refusal verilator_synth "$verilator_bin" --lint-only -DSYNTHESIS --top-module gn_mem_badsize_tb \
  "${sources[@]}"
expect_refusal slang_sim slang --top gn_mem_badsize_tb "${sources[@]}"
expect_refusal slang_synth slang -DSYNTHESIS --top gn_mem_badsize_tb "${sources[@]}"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

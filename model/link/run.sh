#!/usr/bin/env bash
# ============================================================================
# run.sh : build and check the link model and its sanity mutants
# ============================================================================

set -u

model_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=${1:?usage: run.sh BUILD_DIR}
rumur=${RUMUR:-rumur}
cc=${MODEL_CC:-cc}
time_limit=300
expected_covers=8
passed=0
failed=0

mkdir -p "$build_dir/mutants"

# generate, compile and run one model, leaving its log beside the binary
check_model() {
  local source=$1 stem=$2
  "$rumur" --threads 2 --output "$stem.c" "$source" > "$stem.gen.log" 2>&1 || return 90
  "$cc" -O2 -mcx16 -o "$stem" "$stem.c" -lpthread > "$stem.cc.log" 2>&1 || return 91
  timeout "$time_limit" "$stem" > "$stem.log" 2>&1
}

# ----------------------------------------------------------------------------
# Model
# ----------------------------------------------------------------------------

check_model "$model_dir/link.m" "$build_dir/link"
status=$?
log=$build_dir/link.log
states=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" 2>/dev/null | sed 's/^[[:space:]]*//')
covers=$(grep -cE 'cover ".*" hit [1-9][0-9]* times' "$log" 2>/dev/null)
covers=${covers:-0}
if [ "$status" -eq 0 ] && grep -q 'No error found' "$log" && [ -n "$states" ] \
  && [ "$covers" -eq "$expected_covers" ]; then
  echo "link.m: no error found, $states"
  grep -E 'cover ".*" hit' "$log" | sed 's/^[[:space:]]*/  /'
  passed=$((passed + 1))
else
  echo "link.m: FAILED (exit $status, $covers of $expected_covers covers hit, see $log)"
  failed=$((failed + 1))
fi

# ----------------------------------------------------------------------------
# Sanity mutants (deliberate test bugs on copies)
# ----------------------------------------------------------------------------

while IFS=$'\t' read -r name expression || [ -n "$name" ]; do
  case $name in '#'* | '') continue ;; esac
  copy=$build_dir/mutants/$name
  sed -e "$expression" "$model_dir/link.m" > "$copy.m"
  if cmp -s "$copy.m" "$model_dir/link.m"; then
    echo "mutant $name: FAILED (edit did not apply)"
    failed=$((failed + 1))
    continue
  fi
  check_model "$copy.m" "$copy"
  status=$?
  reason=$(grep -A2 'error trace for the error' "$copy.log" 2>/dev/null | tail -1 | sed 's/^[[:space:]]*//')
  if [ "$status" -ne 0 ] && [ "$status" -lt 90 ] && [ "$status" -ne 124 ] && [ -n "$reason" ]; then
    echo "mutant $name: caught ($reason)"
    passed=$((passed + 1))
  else
    echo "mutant $name: FAILED (exit $status, no error trace, see $copy.log)"
    failed=$((failed + 1))
  fi
done < "$model_dir/mutants.tsv"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

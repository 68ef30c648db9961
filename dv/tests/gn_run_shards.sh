#!/usr/bin/env bash
# ============================================================================
# gn_run_shards.sh : run the gn_top test list in parallel shards
# ============================================================================
# usage: gn_run_shards.sh <testbench> <shards> <log directory> [run arguments]

set -u

bench=$1
shards=$2
logs=$3
shift 3

mkdir -p "$logs"
declare -a pids

# launch
for ((shard = 0; shard < shards; shard++)); do
  "$bench" "$@" --shard "$shard/$shards" > "$logs/shard_$shard.log" 2>&1 &
  pids[shard]=$!
done

# collect
passed=0
failed=0
for ((shard = 0; shard < shards; shard++)); do
  wait "${pids[shard]}"
  status=$?
  log="$logs/shard_$shard.log"
  grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$log"
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)

  # A shard that dies or exits without its summary line counts as a failure.
  if [[ -z $summary ]]; then
    echo "FAIL shard_$shard (exit status $status, no summary line)"
    failed=$((failed + 1))
    continue
  fi
  read -r shard_passed _ shard_failed _ <<< "$summary"
  passed=$((passed + shard_passed))
  failed=$((failed + shard_failed))
  if ((status != 0 && shard_failed == 0)); then
    echo "FAIL shard_$shard (exit status $status with no failed test)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
((failed == 0 && passed > 0))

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
# Each shard's lines are passed on as they come, so that a caller that
# watches for the first FAIL line (the mutant runner) sees it at once. The
# summary lines are kept to the shard logs and added up below.
for ((shard = 0; shard < shards; shard++)); do
  (
    set -o pipefail
    "$bench" "$@" --shard "$shard/$shards" 2>&1 | tee "$logs/shard_$shard.log" |
      sed -u -E '/^[0-9]+ passed, [0-9]+ failed$/d'
  ) &
  pids[shard]=$!
done

# collect
passed=0
failed=0
for ((shard = 0; shard < shards; shard++)); do
  wait "${pids[shard]}"
  status=$?
  log="$logs/shard_$shard.log"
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

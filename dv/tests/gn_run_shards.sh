#!/usr/bin/env bash
# ============================================================================
# gn_run_shards.sh : run a testbench's test list in parallel shards
# ============================================================================
# usage: gn_run_shards.sh [--queue <target>] <testbench> <shards> <log directory> [run arguments]

set -u

target=
if [[ ${1:-} == --queue ]]; then
  target=$2
  shift 2
fi
bench=$1
shards=$2
logs=$3
shift 3

summary_re='^[0-9]+ passed, [0-9]+ failed$'
regress_list="$(cd "$(dirname "$0")" && pwd)/regress_only.txt"

mkdir -p "$logs"
rm -f "$logs"/shard_*.log
declare -a pids

# ----------------------------------------------------------------------------
# Test queue
# ----------------------------------------------------------------------------

# With --queue every test runs in its own process (--test) and the shards
# take tests from one queue. Unless SUITE is regress, the cases that
# regress_only.txt lists for the target are left out.
if [[ -n $target ]]; then
  if ! listing=$("$bench" "$@" --list) || [[ -z $listing ]]; then
    echo "FAIL list ($bench gave no test list)"
    echo "0 passed, 1 failed"
    exit 1
  fi
  mapfile -t listed <<< "$listing"

  # regress-only cases of this target
  if [[ ! -f $regress_list ]]; then
    echo "FAIL regress_only ($regress_list missing)"
    echo "0 passed, 1 failed"
    exit 1
  fi
  declare -A held=()
  bad=0
  while read -r line_target line_case extra; do
    [[ -z $line_target ]] && continue
    if [[ -z $line_case || -n $extra ]]; then
      echo "FAIL regress_only (line '$line_target $line_case $extra' is not 'target case')"
      bad=1
    elif [[ $line_target == "$target" ]]; then
      held[$line_case]=1
    fi
  done < <(sed 's/#.*//' "$regress_list")
  # against the whole list, because a +test or --test argument narrows the listing
  if ! whole=$("$bench" --list) || [[ -z $whole ]]; then
    echo "FAIL list ($bench gave no test list)"
    echo "0 passed, 1 failed"
    exit 1
  fi
  for name in "${!held[@]}"; do
    if ! grep -qx -- "$name" <<< "$whole"; then
      echo "FAIL regress_only ($target has no test $name)"
      bad=1
    fi
  done
  if ((bad)); then
    echo "0 passed, 1 failed"
    exit 1
  fi

  # Tests without a time from the last run go first, in table order, then
  # the rest longest first.
  mkdir -p "$logs/tests"
  declare -a order=()
  timed=""
  for name in "${listed[@]}"; do
    if [[ ${SUITE:-ci} != regress && -n ${held[$name]:-} ]]; then
      continue
    fi
    seconds=$(awk 'NF == 2 { print $1 + $2 }' "$logs/tests/${name//\//_}.cpu" 2>/dev/null)
    if [[ -z $seconds ]]; then
      order+=("$name")
    else
      timed+="$seconds $name"$'\n'
    fi
  done
  while read -r _ name; do
    [[ -n $name ]] && order+=("$name")
  done < <(sort -rn <<< "$timed")
  echo "${#order[@]} tests of ${#listed[@]} listed (suite ${SUITE:-ci}, ${#held[@]} regress-only)"

  echo 0 > "$logs/queue.next"
  take() {
    flock "$logs/queue.lock" sh -c 'n=$(cat "$1"); echo $((n + 1)) > "$1"; echo "$n"' take "$logs/queue.next"
  }

  # CPU seconds of each test, kept for the order of the next run
  timer=()
  if [[ -x /usr/bin/time ]]; then
    timer=(/usr/bin/time -f '%U %S' -o)
  fi

  # a case name may hold a slash, which its file names replace
  run_queue() {
    local log=$1 passed=0 failed=0 index name file status summary test_passed test_failed
    shift
    : > "$log"
    while index=$(take) && ((index < ${#order[@]})); do
      name=${order[index]}
      file=$logs/tests/${name//\//_}
      rm -f "$file.cpu"
      ${timer[@]+"${timer[@]}" "$file.cpu"} "$bench" "$@" --test "$name" 2>&1 |
        tee "$file.log" | sed -u -E "/$summary_re/d"
      status=${PIPESTATUS[0]}
      cat "$file.log" >> "$log"
      summary=$(grep -E "$summary_re" "$file.log" | tail -n 1)
      if [[ -z $summary ]]; then
        echo "FAIL $name (exit status $status, no summary line)" | tee -a "$log"
        failed=$((failed + 1))
        continue
      fi
      read -r test_passed _ test_failed _ <<< "$summary"
      passed=$((passed + test_passed))
      failed=$((failed + test_failed))
      if ((status != 0 && test_failed == 0)); then
        echo "FAIL $name (exit status $status with no failed test)" | tee -a "$log"
        failed=$((failed + 1))
      fi
    done
    echo "$passed passed, $failed failed" >> "$log"
  }

  shards=$((shards < ${#order[@]} ? shards : ${#order[@]}))
  if ((shards == 0)); then
    echo "FAIL list (no test left to run)"
    echo "0 passed, 1 failed"
    exit 1
  fi
  for ((shard = 0; shard < shards; shard++)); do
    run_queue "$logs/shard_$shard.log" "$@" &
    pids[shard]=$!
  done
else

  # Without --queue each shard runs the testbench once with --shard i/n.
  # Each shard's lines are passed on as they come, so that a caller that
  # watches for the first FAIL line (the mutant runner) sees it at once. The
  # summary lines are kept to the shard logs and added up below.
  for ((shard = 0; shard < shards; shard++)); do
    (
      set -o pipefail
      "$bench" "$@" --shard "$shard/$shards" 2>&1 | tee "$logs/shard_$shard.log" |
        sed -u -E "/$summary_re/d"
    ) &
    pids[shard]=$!
  done
fi

# ----------------------------------------------------------------------------
# Totals
# ----------------------------------------------------------------------------

passed=0
failed=0
for ((shard = 0; shard < shards; shard++)); do
  wait "${pids[shard]}"
  status=$?
  log="$logs/shard_$shard.log"
  summary=$(grep -E "$summary_re" "$log" | tail -n 1)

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

if [[ -n $target ]]; then
  cpu=$(for name in "${order[@]}"; do cat "$logs/tests/${name//\//_}.cpu" 2>/dev/null; done |
        awk 'NF == 2 { sum += $1 + $2; n++ } END { printf "%.0f s in %d tests", sum, n }')
  echo "cpu: $cpu"
fi
echo "$passed passed, $failed failed"
((failed == 0 && passed > 0))

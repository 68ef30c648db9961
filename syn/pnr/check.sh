#!/usr/bin/env bash
# ============================================================================
# check.sh : pass or fail of one laid-out unit, with its summary row
# ============================================================================

# check.sh --header
# check.sh <unit> <work folder> <steps...>
set -u -o pipefail

format="%-22s %8s %10s %17s %17s %17s %17s %5s %8s %9s %7s  %s\n"
if [ "$1" = --header ]; then
  printf "$format" unit cells area_um2 "WC setup wns/tns" "WC hold wns/tns" \
    "BC setup wns/tns" "BC hold wns/tns" drc unrouted wall peak_GB result
  exit 0
fi

unit=$1
work=$2
shift 2
steps=("$@")
here=$(dirname "$(readlink -f "$0")")
reports=$work/reports/asap7/$unit/base
logs=$work/logs/asap7/$unit/base
summary=$work/summary.txt
rm -f "$summary"
fail=()

# ----------------------------------------------------------------------------
# Steps
# ----------------------------------------------------------------------------

seconds=0
peak=0
for step in "${steps[@]}"; do
  time_file=$work/$step.time
  if [ ! -f "$time_file" ]; then
    fail+=("not run: $step")
    continue
  fi
  read -r elapsed rss status < <(awk -F': ' '
    /Elapsed \(wall clock\)/ { n = split($2, t, ":"); s = 0; for (i = 1; i <= n; i++) s = s * 60 + t[i]; time = s }
    /Maximum resident set size/ { mem = $2 }
    /Command exited with non-zero status|Command terminated by signal/ { status = 1 }
    END { if (time == "" || mem == "") print "x x 1"; else print time, mem, status + 0 }' "$time_file")
  if [ "$status" != 0 ]; then
    fail+=("stopped in $step (log in $work/$step.log)")
    continue
  fi
  seconds=$(awk -v a="$seconds" -v b="$elapsed" 'BEGIN { print a + b }')
  peak=$(( rss > peak ? rss : peak ))
done
wall=$(awk -v s="$seconds" 'BEGIN { printf "%d:%02d:%02d", s / 3600, (s % 3600) / 60, s % 60 }')
peak_gb=$(awk -v k="$peak" 'BEGIN { printf "%.1f", k / 1048576 }')

# ----------------------------------------------------------------------------
# Final report
# ----------------------------------------------------------------------------

# Port budget as the constraints set it
sdc=$here/constraint.sdc
budget_max=$(awk '$1 == "set" && $2 == "port_delay" { print $3 }' "$sdc")
budget_min=$(awk '$1 == "set" && $2 == "port_hold" { print $3 }' "$sdc")
period=$(awk '$1 == "set" && $2 == "clk_period" { print $3 }' "$sdc")

report=$reports/6_gn_pnr.txt
declare -A value
if [ ! -f "$report" ]; then
  fail+=("no final report $report")
else
  while read -r key rest; do
    case "$key" in
      cells)
        read -r cells _ macros _ area <<< "$rest"
        value[cells]=$cells; value[macros]=$macros; value[area]=$area ;;
      corner)
        read -r corner _ setup_wns _ setup_tns _ hold_wns _ hold_tns <<< "$rest"
        value[$corner,setup]=$setup_wns/$setup_tns
        value[$corner,hold]=$hold_wns/$hold_tns
        for slack in "$setup_wns" "$hold_wns"; do
          if ! [[ $slack =~ ^-?[0-9]+\.[0-9]$ ]]; then
            fail+=("$corner: no slack")
          elif awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
            fail+=("$corner: negative slack")
          fi
        done ;;
      worst)
        value[worst,${rest%% *},$(cut -d' ' -f2 <<< "$rest")]=$(cut -d' ' -f3- <<< "$rest") ;;
      nets)
        read -r _ _ unrouted <<< "$rest"
        value[unrouted]=$unrouted ;;
      port_missing)
        fail+=("no port delay on $rest") ;;
      ports)
        read -r ports _ missing <<< "$rest"
        value[ports]=$ports
        [ "$missing" = 0 ] || fail+=("$missing ports without a minimum and a maximum delay") ;;
      clock)
        read -r name clock_period <<< "$rest"
        value[clocks]=$(( ${value[clocks]:-0} + 1 ))
        awk -v a="$clock_period" -v b="$period" 'BEGIN { exit !(a == b) }' || \
          fail+=("clock $name period $clock_period, not $period") ;;
      port_delay)
        read -r direction bound delay <<< "$rest"
        expected=$([ "$bound" = max ] && echo "$budget_max" || echo "$budget_min")
        awk -v a="$delay" -v b="$expected" 'BEGIN { exit !(a == b) }' || \
          fail+=("$direction $bound delay $delay, not $expected") ;;
      done)
        value[done]=1 ;;
      *)
        fail+=("unparsed: $key $rest") ;;
    esac
  done < "$report"
  [ -n "${value[done]:-}" ] || fail+=("final report incomplete")
  [ -n "${value[ports]:-}" ] || fail+=("no port count")
  [ "${value[clocks]:-0}" = 1 ] || fail+=("expected one clock")
  for corner in WC BC; do
    [ -n "${value[$corner,setup]:-}" ] || fail+=("no $corner slack")
  done
  [ "${value[unrouted]:-x}" = 0 ] || fail+=("${value[unrouted]:-no count of} unrouted nets")
fi

# Violations left by the detailed router, from its own metrics
route_json=$logs/5_2_route.json
drc=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' \
  "$route_json" 2>/dev/null)
if ! [[ $drc =~ ^[0-9]+$ ]]; then
  fail+=("no router DRC count in $route_json")
  drc=-
elif [ "$drc" != 0 ]; then
  fail+=("$drc router DRC violations")
fi

# ----------------------------------------------------------------------------
# Row
# ----------------------------------------------------------------------------

result=pass
[ ${#fail[@]} -eq 0 ] || result=FAIL
printf "$format" "$unit" "${value[cells]:--}" "${value[area]:--}" "${value[WC,setup]:--}" \
  "${value[WC,hold]:--}" "${value[BC,setup]:--}" "${value[BC,hold]:--}" "$drc" \
  "${value[unrouted]:--}" "$wall" "$peak_gb" "$result" | tee "$summary"
for corner in WC BC; do
  for check in setup hold; do
    worst=${value[worst,$corner,$check]:-}
    if [ -n "$worst" ] && [[ $worst == -* ]]; then
      echo "  worst $corner $check: $worst" | tee -a "$summary"
    fi
  done
done
for reason in "${fail[@]}"; do
  echo "  FAIL: $reason" | tee -a "$summary"
done
[ "$result" = pass ]

#!/usr/bin/env bash
set -euo pipefail

work=$1
unit=$2
report=$work/report.txt
route_log=$work/logs/asap7/$unit/base/5_2_route.log
drc_report=$work/reports/asap7/$unit/base/5_route_drc.rpt

fail() {
  echo "pnr: $unit $*" >&2
  exit 1
}

[[ -f $report ]] || fail "has no report ($report)"
expected=("summary" "constraint check" "worst setup path WC" "worst hold path WC"
  "worst setup path BC" "worst hold path BC")
if grep -q '^reset_pins [1-9]' "$report"; then
  expected+=("worst recovery path WC" "worst removal path WC")
fi
expected+=("end")
mapfile -t found < <(sed -n 's/^== //p' "$report")
[[ "${found[*]}" == "${expected[*]}" ]] ||
  fail "report sections are '${found[*]}', expected '${expected[*]}'"
section() { sed -n "/^== $1\$/,/^== /p" "$report" | sed '1d;$d'; }

# every summary line must parse
number='-?[0-9]+(\.[0-9]+)?'
declare -A setup hold recovery removal
period= routed= nets= cells= macros= area= reset_pins=
while read -r line; do
  if [[ $line =~ ^unit\ $unit\ period_ps\ ($number)$ ]]; then
    period=${BASH_REMATCH[1]}
  elif [[ $line =~ ^routed_nets\ ([0-9]+)\ of\ ([0-9]+)$ ]]; then
    routed=${BASH_REMATCH[1]}
    nets=${BASH_REMATCH[2]}
  elif [[ $line =~ ^cells\ ([0-9]+)\ macros\ ([0-9]+)\ area_um2\ ($number)$ ]]; then
    cells=${BASH_REMATCH[1]}
    macros=${BASH_REMATCH[2]}
    area=${BASH_REMATCH[3]}
  elif [[ $line =~ ^setup_wns_ps\ (WC|BC)\ ($number)$ ]]; then
    setup[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
  elif [[ $line =~ ^hold_wns_ps\ (WC|BC)\ ($number)$ ]]; then
    hold[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
  elif [[ $line =~ ^reset_pins\ ([0-9]+)$ ]]; then
    reset_pins=${BASH_REMATCH[1]}
  elif [[ $line =~ ^recovery_wns_ps\ (WC|BC)\ ($number|none)$ ]]; then
    recovery[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
  elif [[ $line =~ ^removal_wns_ps\ (WC|BC)\ ($number|none)$ ]]; then
    removal[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
  else
    fail "summary line not parsed: '$line'"
  fi
done < <(section "summary")
for value in period routed nets cells macros area reset_pins; do
  [[ -n ${!value} ]] || fail "summary has no $value"
done
for corner in WC BC; do
  [[ -n ${setup[$corner]:-} && -n ${hold[$corner]:-} ]] || fail "summary has no slack at $corner"
  [[ -n ${recovery[$corner]:-} && -n ${removal[$corner]:-} ]] || fail "summary has no reset slack at $corner"
  # a design with reset pins must have timed reset paths
  if ((reset_pins > 0)) && [[ ${recovery[$corner]} == none || ${removal[$corner]} == none ]]; then
    fail "has $reset_pins reset pins and no timed recovery or removal path at $corner"
  fi
done

# the router's count after its last iteration, and its report of them
[[ -f $route_log && -f $drc_report ]] || fail "detailed route log or DRC report is missing"
drc=$(sed -n 's/.*Number of violations = \([0-9][0-9]*\).*/\1/p' "$route_log" | tail -1)
[[ -n $drc ]] || fail "router violation count not found in $route_log"
listed=$(grep -c '^ *violation type' "$drc_report" || true)
((listed == drc)) || fail "router log gives $drc violations and its report lists $listed"

elapsed=$(cat "$work/elapsed_s.txt" 2>/dev/null || true)
[[ $elapsed =~ ^$number$ ]] || fail "flow run time not found"

# largest resident set of any flow step, from the step logs
peak_kb=0
peak_step=
for log in "$work"/logs/asap7/"$unit"/base/*.log; do
  kb=$(sed -n 's/.*Peak memory: \([0-9][0-9]*\)KB.*/\1/p' "$log" | sort -n | tail -1)
  if [[ -n $kb ]] && ((kb > peak_kb)); then
    peak_kb=$kb
    peak_step=$(basename "$log" .log)
  fi
done
((peak_kb > 0)) || fail "no peak memory found in the step logs"

printf '%s routed_nets=%s/%s drc=%s setup_wc_ps=%s setup_bc_ps=%s hold_wc_ps=%s hold_bc_ps=%s' \
  "$unit" "$routed" "$nets" "$drc" "${setup[WC]}" "${setup[BC]}" "${hold[WC]}" "${hold[BC]}"
printf ' recovery_wc_ps=%s recovery_bc_ps=%s removal_wc_ps=%s removal_bc_ps=%s' \
  "${recovery[WC]}" "${recovery[BC]}" "${removal[WC]}" "${removal[BC]}"
printf ' cells=%s macros=%s area_um2=%s run_s=%.0f peak_mb=%d peak_step=%s\n' \
  "$cells" "$macros" "$area" "$elapsed" $((peak_kb / 1024)) "$peak_step"

# check_setup finds unclocked registers, missing port delays and loops
findings=$(section "constraint check" | grep -v '^\s*$' || true)
[[ -z $findings ]] || fail "constraint check is not clean: $findings"

status=0
((nets > 0 && cells > 0)) || fail "has no nets or cells"
((routed == nets)) || { echo "pnr: $unit has $((nets - routed)) unrouted nets" >&2; status=1; }
((drc == 0)) || { echo "pnr: $unit has $drc router DRC violations" >&2; status=1; }
for corner in WC BC; do
  if awk -v slack="${setup[$corner]}" -v period="$period" 'BEGIN { exit !(slack >= period) }'; then
    echo "pnr: $unit has no timed setup path at $corner" >&2
    status=1
  fi
  if awk -v slack="${setup[$corner]}" 'BEGIN { exit !(slack < 0) }'; then
    echo "pnr: $unit fails setup at $corner, worst path:" >&2
    section "worst setup path $corner" >&2
    status=1
  fi
  if awk -v slack="${hold[$corner]}" 'BEGIN { exit !(slack < 0) }'; then
    echo "pnr: $unit fails hold at $corner, worst path:" >&2
    section "worst hold path $corner" >&2
    status=1
  fi
  for check in recovery removal; do
    declare -n slacks=$check
    if [[ ${slacks[$corner]} != none ]] && awk -v slack="${slacks[$corner]}" 'BEGIN { exit !(slack < 0) }'; then
      echo "pnr: $unit fails $check at $corner, worst path at WC:" >&2
      section "worst $check path WC" >&2
      status=1
    fi
    unset -n slacks
  done
done
exit $status

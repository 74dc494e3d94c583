#!/usr/bin/env bash
set -euo pipefail

report=$1
unit=$2

# every section must be present, in order
expected=("summary" "constraint check" "worst endpoints" "worst start and end points" "worst paths"
  "worst internal paths" "hold" "area" "units" "end")
mapfile -t found < <(sed -n 's/^== //p' "$report")
if [[ "${found[*]}" != "${expected[*]}" ]]; then
  echo "synth: $unit report sections are '${found[*]}', expected '${expected[*]}'" >&2
  exit 1
fi

line=$(grep -E "^$unit wns_ps=" "$report" || true)
number='-?[0-9]+(\.[0-9]+)?'
if ! [[ "$line" =~ ^$unit\ wns_ps=($number)\ cells=([0-9]+)\ area_um2=($number)$ ]]; then
  echo "synth: $unit summary line not parsed: '$line'" >&2
  exit 1
fi
wns=${BASH_REMATCH[1]}
cells=${BASH_REMATCH[3]}
echo "$line"
hold=$(sed -n 's/^hold_wns_ps //p' "$report")
if ! [[ "$hold" =~ ^$number$ ]]; then
  echo "synth: $unit hold slack not parsed: '$hold'" >&2
  exit 1
fi
echo "$unit hold_wns_ps=$hold (BC corner)"
internal=$(sed -n 's/^internal_wns_ps //p' "$report")
if ! [[ "$internal" =~ ^($number|none)$ ]]; then
  echo "synth: $unit register-to-register slack not parsed: '$internal'" >&2
  exit 1
fi
echo "$unit internal_wns_ps=$internal (register to register, WC corner)"
section() { sed -n "/^== $1\$/,/^== /p" "$report" | sed '1d;$d'; }
# rows end in the slack, and a pin can carry its cell name in parentheses
paths=$(section "worst start and end points" | awk 'NF >= 3 && $NF ~ /^-?[0-9]+(\.[0-9]+)?$/')
if [[ -z "$paths" ]]; then
  echo "synth: $unit report lists no start and end points" >&2
  exit 1
fi
head -20 <<<"$paths"
units=$(section "units" | sed '1d')
if [[ -z "$units" ]]; then
  echo "synth: $unit report has no unit rows" >&2
  exit 1
fi
section "units"

# any finding of check_setup (unclocked register, missing port delay,
# unconstrained endpoint, loop) fails the run rather than passing it
findings=$(sed -n '/^== constraint check$/,/^== worst endpoints$/p' "$report" | sed '1d;$d' | grep -v '^\s*$' || true)
if [[ -n "$findings" ]]; then
  echo "synth: $unit constraint check is not clean:" >&2
  echo "$findings" >&2
  exit 1
fi
if (( cells == 0 )); then
  echo "synth: $unit has no cells" >&2
  exit 1
fi
period=$(sed -n 's/^unit .* period_ps \([0-9.]*\)$/\1/p' "$report")
if [[ -z "$period" ]]; then
  echo "synth: $unit clock period not parsed" >&2
  exit 1
fi

# a slack at or above the period means no path was timed
if awk -v slack="$wns" -v period="$period" 'BEGIN { exit !(slack >= period) }'; then
  echo "synth: $unit has no timed path" >&2
  exit 1
fi
if awk -v slack="$wns" 'BEGIN { exit !(slack < 0) }'; then
  echo "synth: $unit has negative setup slack at the slow corner, see $report" >&2
  exit 1
fi
if awk -v slack="$hold" 'BEGIN { exit !(slack < 0) }'; then
  echo "synth: $unit has negative hold slack at the fast corner, see $report" >&2
  exit 1
fi

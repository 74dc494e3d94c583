#!/usr/bin/env bash
# Runs every SymbiYosys proof in formal/sby, or in SBY_DIR, and prints one result line per proof.
set -u

jobs=${JOBS:-4}
build=${BUILD:-build}
limit=${FORMAL_TIMEOUT:-1800}
only=${PROOFS:-}
configs=${SBY_DIR:-formal/sby}
work=$build/formal
mkdir -p "$work"

run_proof() {
  local name=$1
  local config=$configs/$name.sby
  local dir=$work/$name
  local mode depth status

  rm -rf "$work/$name.result" "$dir"
  timeout "$limit" sby -f -d "$dir" "$config" >"$work/$name.log" 2>&1
  local code=$?
  mode=$(awk '$1 == "mode" { print $2 }' "$config")
  depth=$(awk '$1 == "depth" { print $2 }' "$config")
  status=$(cut -d' ' -f1 "$dir/status" 2>/dev/null)

  if [ $code -eq 124 ]; then
    echo "failed $name: time-out after $limit s" >"$work/$name.result"
  elif [ "$status" != PASS ] || [ $code -ne 0 ]; then
    local reason
    reason=$(grep -m1 -E "failed assertion|ERROR|UNKNOWN" "$work/$name.log" | sed 's/^SBY *[0-9:]* *//')
    echo "failed $name: ${status:-no status, exit $code} ${reason}" >"$work/$name.result"
  elif [ "$mode" = prove ]; then
    echo "proved $name" >"$work/$name.result"
  elif [ "$mode" = bmc ] && [ -n "$depth" ]; then
    echo "bounded $name: depth $depth" >"$work/$name.result"
  else
    echo "failed $name: mode ${mode:-unknown} without a stated depth" >"$work/$name.result"
  fi
}

names=()
for config in "$configs"/*.sby; do
  name=$(basename "$config" .sby)
  if [ -n "$only" ] && ! [[ " $only " == *" $name "* ]]; then
    continue
  fi
  names+=("$name")
done

if [ ${#names[@]} -eq 0 ]; then
  echo "formal: failed, no proof selected"
  exit 1
fi

running=0
for name in "${names[@]}"; do
  run_proof "$name" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

status=0
for name in "${names[@]}"; do
  if [ -f "$work/$name.result" ]; then
    line=$(cat "$work/$name.result")
  else
    line="failed $name: no result"
  fi
  echo "formal: $line"
  case "$line" in
    proved* | bounded*) ;;
    *) status=1 ;;
  esac
done
exit $status

#!/usr/bin/env bash
# Runs every planted fault of formal/faults.tsv against its proof and prints one result line per
# fault. A fault is killed only when the bounded run of its copy finds a failed assertion.
set -u

table=${FAULTS_TABLE:-formal/faults.tsv}
jobs=${JOBS:-4}
build=${BUILD:-build}
limit=${FAULT_TIMEOUT:-600}
only=${PROOFS:-}
root=$(pwd)
work=$build/formal/faults
mkdir -p "$work"
work=$(realpath "$work")

# The copy's proof runs as a bounded check at the fault's depth with the proof's own engine. A proof
# on abc runs on smtbmc with yices instead, because only smtbmc names the failed assertion and
# yosys-witness fails to convert the abc trace of the row lock table.
bounded_config() {
  local source=$1 depth=$2 define=$3
  awk -v depth="$depth" -v define="$define" '
    /^\[/ { section = $0 }
    section == "[options]" && $1 == "mode" { print "mode bmc"; next }
    section == "[options]" && $1 == "depth" { next }
    section == "[options]" && /^$/ && !done { print "depth " depth; done = 1 }
    section == "[engines]" && $1 == "abc" { print "smtbmc yices"; next }
    section == "[script]" && $1 == "read_slang" && define != "-" { sub(/^read_slang/, "read_slang -D " define) }
    { print }
  ' "$source"
}

run_fault() {
  local id=$1 proof=$2 depth=$3 file=$4 old=$5 new=$6 assertion=$7 define=$8
  local copy=$work/$id
  local config=formal/sby/$proof.sby
  local result=$work/$id.result

  rm -rf "$copy" "$result"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/formal" "$copy/"
  if [ ! -f "$config" ]; then
    echo "failed $id: no proof $proof" >"$result"
    return
  fi
  if ! python3 - "$copy/$file" "$old" "$new" <<'EOF'; then
import sys
path, old, new = sys.argv[1:4]
text = open(path).read()
if text.count(old) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(old, new))
EOF
    echo "failed $id: old text not found exactly once in $file" >"$result"
    return
  fi
  # the proof reads its sources from the copy, and awk gives the last line its own newline
  bounded_config "$config" "$depth" "$define" >"$copy/fault.sby"
  grep -q '^depth ' "$copy/fault.sby" || sed -i "/^\[options\]/a depth $depth" "$copy/fault.sby"

  (cd "$copy" && timeout "$limit" sby -f -d run fault.sby >"$work/$id.log" 2>&1)
  local code=$?
  local status
  status=$(cut -d' ' -f1 "$copy/run/status" 2>/dev/null)
  if [ $code -eq 124 ]; then
    echo "failed $id: time-out after $limit s" >"$result"
  elif [ "$status" = FAIL ] && [ "$assertion" != - ] && grep -q "Assert failed.*\b$assertion\b" "$work/$id.log"; then
    echo "killed $id ($proof, depth $depth) by $assertion" >"$result"
  elif [ "$status" = FAIL ] && [ "$assertion" != - ] && grep -q "Assert failed" "$work/$id.log"; then
    local seen
    seen=$(grep -m1 "Assert failed" "$work/$id.log" | sed 's/^SBY *[0-9:]* *//')
    echo "failed $id: $proof failed, but not on $assertion (${seen})" >"$result"
  elif [ "$status" = FAIL ] && grep -q "Assert failed" "$work/$id.log"; then
    local where
    where=$(grep -m1 "failed assertion" "$work/$id.log" |
      sed -E 's/.*failed assertion [^.]*\.([^ ]*) at .* (step [0-9]+).*/\1, \2/')
    echo "killed $id ($proof, depth $depth): $where" >"$result"
  elif [ "$status" = PASS ]; then
    echo "failed $id: survived $proof at depth $depth" >"$result"
  else
    local reason
    reason=$(grep -m1 -E "ERROR|UNKNOWN" "$work/$id.log" | sed 's/^SBY *[0-9:]* *//')
    echo "failed $id: ${status:-no status, exit $code} ${reason}" >"$result"
  fi
}

if [ ! -f "$table" ]; then
  echo "formal faults: failed, no table $table"
  exit 1
fi

rows=()
while IFS=$'\t' read -r id proof depth file old new assertion define description; do
  [ -n "$id" ] && [ "$id" != id ] || continue
  [[ "$id" == \#* ]] && continue
  if [ -n "$only" ] && ! [[ " $only " == *" $proof "* ]]; then
    continue
  fi
  rows+=("$id"$'\t'"$proof"$'\t'"$depth"$'\t'"$file"$'\t'"$old"$'\t'"$new"$'\t'"$assertion"$'\t'"$define")
done <"$table"

if [ ${#rows[@]} -eq 0 ]; then
  echo "formal faults: none for the selected proofs"
  exit 0
fi

running=0
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id proof depth file old new assertion define <<<"$row"
  run_fault "$id" "$proof" "$depth" "$file" "$old" "$new" "$assertion" "$define" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

status=0
for row in "${rows[@]}"; do
  id=${row%%$'\t'*}
  if [ -f "$work/$id.result" ]; then
    line=$(cat "$work/$id.result")
  else
    line="failed $id: no result"
  fi
  echo "formal fault: $line"
  case "$line" in
    killed*) ;;
    *) status=1 ;;
  esac
done
exit $status

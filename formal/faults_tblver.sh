#!/usr/bin/env bash
# Plants each fault of formal/faults_tblver.tsv in a copy of the tree under the build folder, runs
# its proof there as a bounded check at the fault's depth, without the harness invariants, and
# passes only when every copy fails on the assertion that the row names.
set -u

table=formal/faults_tblver.tsv
jobs=${JOBS:-4}
build=${BUILD:-build}
limit=${FAULT_TIMEOUT:-1200}
only=${FAULTS:-}
root=$(pwd)
work=$build/formal/faults_tblver
mkdir -p "$work"
work=$(realpath "$work")

run_fault() {
  local id=$1 proof=$2 depth=$3 file=$4 old=$5 new=$6 assertion=$7
  local copy=$work/$id
  local result=$work/$id.result
  local code status seen

  rm -rf "$copy" "$result"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/formal" "$copy/"
  if ! python3 - "$copy/$file" "$old" "$new" <<'PY'; then
import sys
path, old, new = sys.argv[1:4]
text = open(path).read()
if text.count(old) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(old, new))
PY
    echo "failed $id: old text not found exactly once in $file" >"$result"
    return
  fi

  # the proof's own script and engine, as a bounded run at the fault's depth
  awk -v depth="$depth" '
    /^\[/ { section = $0 }
    section == "[options]" && $1 == "mode" { print "mode bmc"; next }
    section == "[options]" && $1 == "depth" { print "depth " depth; next }
    section == "[script]" && $1 == "read_slang" { sub(/^read_slang/, "read_slang -D TBLVER_PROPERTIES_ONLY") }
    { print }
  ' "formal/sby/$proof.sby" >"$copy/fault.sby"

  (cd "$copy" && timeout "$limit" sby -f -d run fault.sby >"$work/$id.log" 2>&1)
  code=$?
  status=$(cut -d' ' -f1 "$copy/run/status" 2>/dev/null)
  if [ $code -eq 124 ]; then
    echo "failed $id: time-out after $limit s" >"$result"
  elif [ "$status" = FAIL ] && grep -q "Assert failed.*\b$assertion\b" "$work/$id.log"; then
    echo "killed $id ($proof, depth $depth) by $assertion" >"$result"
  elif [ "$status" = FAIL ]; then
    seen=$(grep -m1 "Assert failed" "$work/$id.log" | sed 's/^SBY *[0-9:]* *//')
    echo "failed $id: $proof failed, but not on $assertion (${seen})" >"$result"
  elif [ "$status" = PASS ]; then
    echo "failed $id: survived $proof at depth $depth" >"$result"
  else
    echo "failed $id: ${status:-no status, exit $code}" >"$result"
  fi
}

if [ ! -f "$table" ]; then
  echo "formal faults: failed, no table $table"
  exit 1
fi

ids=()
running=0
while IFS=$'\t' read -r id proof depth file old new assertion description; do
  case "$id" in '' | id | \#*) continue ;; esac
  if [ -n "$only" ] && ! [[ " $only " == *" $id "* ]]; then
    continue
  fi
  ids+=("$id")
  run_fault "$id" "$proof" "$depth" "$file" "$old" "$new" "$assertion" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done <"$table"
wait

if [ ${#ids[@]} -eq 0 ]; then
  echo "formal faults: failed, no rows in $table"
  exit 1
fi

status=0
for id in "${ids[@]}"; do
  line=$(cat "$work/$id.result" 2>/dev/null || echo "failed $id: no result")
  echo "formal fault: $line"
  case "$line" in
    killed*) ;;
    *) status=1 ;;
  esac
done
exit $status

#!/usr/bin/env bash
# Applies each mutant of the table to its own copy of the tree and runs the test named for it.
set -u
table=${TABLE:-dv/mutants/mutants.tsv}
waivers=dv/mutants/waivers.tsv
jobs=${JOBS:-4}
only=${MUTANTS:-}
root=$(pwd)
work=$root/build/mutants
mkdir -p "$work"
rm -f "$work"/*.result

run_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$copy/"
  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$copy/$file" "$line" "$old" "$new"; then
    echo -e "$id\tline gone" >"$work/$id.result"
    return
  fi
  (cd "$copy" && TEST=$test JOBS=1 BUILD=build bash dv/run_tests.sh >"$work/$id.log" 2>&1)
  if grep -q "^FAIL $test.*no binary" "$work/$id.log"; then
    echo -e "$id\tbuild error" >"$work/$id.result"
  elif grep -q "^PASS $test" "$work/$id.log"; then
    echo -e "$id\tsurvived" >"$work/$id.result"
  elif grep -q "^FAIL $test.*wall-clock time-out" "$work/$id.log"; then
    echo -e "$id\twall-clock time-out" >"$work/$id.result"
  elif grep -qE "^(KNOWN )?FAIL $test" "$work/$id.log"; then
    echo -e "$id\tkilled" >"$work/$id.result"
  else
    echo -e "$id\tno result" >"$work/$id.result"
  fi
}

prove_mutant() {
  local id=$1
  if MUTANTS=$id JOBS=2 bash dv/mutants/eqy/run.sh >"$work/$id.log" 2>&1; then
    echo -e "$id\tproved equivalent" >"$work/$id.result"
  else
    echo -e "$id\tnot proved" >"$work/$id.result"
  fi
}

while IFS=$'\t' read -r id file line kind old new test; do
  [ -z "$only" ] || echo " $only " | grep -q " $id " || continue
  if grep -q "^$id"$'\t' "$waivers"; then
    echo -e "$id\twaived" >"$work/$id.result"
  elif [ -f "dv/mutants/eqy/$id.eqy" ]; then
    prove_mutant "$id" &
  else
    run_mutant "$id" "$file" "$line" "$old" "$new" "$test" &
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 0.5; done
done < <(tail -n +2 "$table")
wait

killed=0 proved=0 waived=0 other=0
for result in "$work"/*.result; do
  [ -e "$result" ] || continue
  cat "$result"
  case "$(cut -f2 "$result")" in
    killed) killed=$((killed + 1)) ;;
    "proved equivalent") proved=$((proved + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done
echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $other not killed"
[ $((killed + proved + waived)) -gt 0 ] && [ "$other" -eq 0 ] && [ "$waived" -le 2 ]

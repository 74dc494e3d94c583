#!/usr/bin/env bash
# Proves mutants equivalent to the RTL with eqy, one proof per file dv/mutants/eqy/<id>.eqy.
set -u
table=${TABLE:-dv/mutants/mutants.tsv}
build=${BUILD:-build}
jobs=${JOBS:-4}
limit=${LIMIT:-1200}
root=$(pwd)
work=$root/$build/mutants/eqy
only=${MUTANTS:-$(ls dv/mutants/eqy/*.eqy 2>/dev/null | xargs -n1 basename 2>/dev/null | sed 's/\.eqy$//')}
mkdir -p "$work"

proved=0 other=0
for id in $only; do
  spec=$root/dv/mutants/eqy/$id.eqy
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ ! -f "$spec" ] || [ -z "$row" ]; then
    echo "$id: no proof file or no table row"
    other=$((other + 1))
    continue
  fi
  IFS=$'\t' read -r _ file line _ old new _ <<<"$row"

  # gold is the tree's rtl, gate the same file with the mutant applied
  dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir/mutant"
  ln -s "$root/rtl" "$dir/rtl"
  if ! python3 "$root/dv/mutants/apply.py" "$root/$file" "$dir/mutant/$(basename "$file")" "$line" "$old" "$new"; then
    echo "$id: line gone"
    other=$((other + 1))
    continue
  fi

  start=$(date +%s)
  (cd "$dir" && timeout "$limit" eqy -j "$jobs" -d proof "$spec" >eqy.log 2>&1)
  status=$?
  seconds=$(($(date +%s) - start))
  # a time-out or an undecided partition is not a proof
  if [ $status -eq 0 ] && grep -q "Successfully proved designs equivalent" "$dir/eqy.log"; then
    echo "$id: proved equivalent in ${seconds} s"
    proved=$((proved + 1))
  elif [ $status -eq 124 ]; then
    echo "$id: time-out after ${seconds} s"
    other=$((other + 1))
  else
    echo "$id: not proved (exit $status, ${seconds} s, see $dir/eqy.log)"
    other=$((other + 1))
  fi
done
echo "$proved proved, $other not proved"
[ "$other" -eq 0 ] && [ "$proved" -gt 0 ]

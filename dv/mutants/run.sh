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
rm -f "$work"/*.result "$work"/*.large

coverage=${COVERAGE:-1}

# Mutant builds take the optimization levels of the unit tests (-O0 for the large benches, -Os for
# the rest), so that ccache serves every generated file that a fault leaves alone from the objects
# of the unit test build. MUTANT_OPT sets one level for all of them instead.
opt=${MUTANT_OPT:-}

# One compiler job per mutant build, and at most half the jobs on the large benches at once. Such a
# build holds about 1 GB in Verilator and up to 3.7 GB in g++ at -O0, and the followers of one bench
# start together once their leader has a result, so eight of them with two g++ jobs each overran the
# 24 GB of an 8-core machine and were left as build errors. Two of them fit in memory beside anything
# else a pool of two runs, so two jobs keep both on the large benches, which would otherwise pass
# through one core one after another.
large_jobs=$((jobs / 2 > 2 ? jobs / 2 : jobs < 2 ? jobs : 2))

# Marks a large build when fewer than large_jobs run, else fails. Beside a running one, a new one
# also waits a minute after the last start and for 6 GB of free memory, because a build reaches its
# peak of about 5 GB only after a minute or two.
large_gap=60
large_free_kib=6000000
last_large=$((-large_gap))
claim_large() {
  local test=$1 id=$2 running
  [[ $large_unit_benches == *" $test "* ]] || return 0
  running=$(find "$work" -maxdepth 1 -name '*.large' | wc -l)
  [ "$running" -lt "$large_jobs" ] || return 1
  if [ "$running" -gt 0 ]; then
    ((SECONDS - last_large >= large_gap)) || return 1
    (($(awk '/^MemAvailable:/ {print $2}' /proc/meminfo) >= large_free_kib)) || return 1
  fi
  : >"$work/$id.large"
  last_large=$SECONDS
}
poll=0.5
# shellcheck source=dv/slots.sh
source dv/slots.sh

# mutants of one test differ in a few generated C++ files, so ccache serves the rest of each build, and
# with the coverage setting of make test also the files of the unit build that filled the same cache
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$work/ccache}
  export CCACHE_BASEDIR=$root
fi

run_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/formal" "$copy/"
  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$copy/$file" "$line" "$old" "$new"; then
    echo -e "$id\tline gone" >"$work/$id.result"
    rm -f "$work/$id.large"
    return
  fi
  (cd "$copy" && SLOT_POOL= TEST=$test JOBS=1 UNIT_BUILD_JOBS=1 BUILD=build COVERAGE=$coverage UNIT_OPT=$opt \
    bash dv/run_tests.sh >"$work/$id.log" 2>&1)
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

  # a killed mutant's tree is of no further use, and forty of them fill gigabytes
  rm -f "$work/$id.large"
  if [ "$(cut -f2 "$work/$id.result")" = killed ]; then
    rm -rf "$copy"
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

# first mutant of each test, which fills the cache for the others
declare -A leader
followers=()
while IFS=$'\t' read -r id file line kind old new test; do
  [ -z "$only" ] || echo " $only " | grep -q " $id " || continue
  if grep -q "^$id"$'\t' "$waivers"; then
    echo -e "$id\twaived" >"$work/$id.result"
  elif [ -f "dv/mutants/eqy/$id.eqy" ]; then
    take_slot 0 2
    prove_mutant "$id" &
    release_slots
  elif [ -z "${leader[$test]:-}" ]; then
    leader[$test]=$id
    until claim_large "$test" "$id"; do sleep "$poll"; done
    take_slot
    run_mutant "$id" "$file" "$line" "$old" "$new" "$test" &
    release_slots
  else
    followers+=("$id"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$test")
  fi
done < <(tail -n +2 "$table")

# the rest, each once its leader has a result
while [ ${#followers[@]} -gt 0 ]; do
  waiting=()
  for row in "${followers[@]}"; do
    IFS=$'\t' read -r id file line old new test <<<"$row"
    if [ -e "$work/${leader[$test]}.result" ] && claim_large "$test" "$id"; then
      take_slot
      run_mutant "$id" "$file" "$line" "$old" "$new" "$test" &
      release_slots
    else
      waiting+=("$row")
    fi
  done
  followers=("${waiting[@]}")
  [ ${#followers[@]} -eq 0 ] || sleep 1
done
wait

killed=0 proved=0 waived=0 other=0
for result in "$work"/*.result; do
  [ -e "$result" ] || continue
  cat "$result"
  case "$(cut -f2 "$result")" in
    killed) killed=$((killed + 1)) ;;
    "proved equivalent") proved=$((proved + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    *)
      other=$((other + 1))
      tail -5 "${result%.result}.log" 2>/dev/null | sed 's/^/  /'
      ;;
  esac
done
echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $other not killed"
[ $((killed + proved + waived)) -gt 0 ] && [ "$other" -eq 0 ] && [ "$waived" -le 2 ]

#!/usr/bin/env bash
# Builds and runs the unit and top-level tests listed in dv/tests and prints one result line per test.
# The unit tests do not depend on the variant, so UNITS=0 leaves them out of a second variant's run,
# and TOPS=0 runs them alone.
# With COVERAGE=1 every testbench is built with line, branch and cover point coverage, and each run writes
# its data to $BUILD/coverage for make coverage.
# PLUSARGS is appended to the command line of every top-level test.
# TB_FILELIST replaces the variant's file list, and TB_EXTRA adds sources after it.
set -u

variant=${VARIANT:-infer}
seed=${SEED:-1}
only=${TEST:-}
jobs=${JOBS:-4}
build=${BUILD:-build}
units=${UNITS:-1}
tops_on=${TOPS:-1}
coverage=${COVERAGE:-0}
plusargs=${PLUSARGS:-}
filelist=${TB_FILELIST:-rtl/mrb_${variant}.f}
read -r -a extra_sources <<<"${TB_EXTRA:-}"
durations=dv/tests/durations.txt
build_jobs=${BUILD_JOBS:-$jobs}
poll=0.2
# shellcheck source=dv/slots.sh
source dv/slots.sh
top=mrb_${variant}
case "$variant" in
  infer) tb_sources=dv/tb/sources.f ;;
  *) tb_sources=dv/tb/sources_$variant.f ;;
esac
results=$build/test/results
logs=$build/test/logs
times=$build/test/times
coverage_data=$build/coverage
mkdir -p "$results" "$logs" "$times" "$build/dv" "$coverage_data"
rm -f "$results"/* "$times"/*

vflags=(--binary --timing --assert -Wall -Wno-fatal -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique
  rtl/lint.vlt -f "$filelist" "${extra_sources[@]}")
[ "$coverage" = 1 ] && vflags+=(--coverage-line --coverage-user dv/coverage/coverage.vlt)

# the top-level testbenches compile their generated code at -O1 instead of Verilator's -Os, which
# cuts the mrb_train C++ build to about a third with no measurable loss of simulation speed; -O1 did
# not build tb_mrb_cache any faster
top_flags=(-MAKEFLAGS OPT_FAST=-O1)

# The large unit testbenches of dv/slots.sh spend minutes in g++ at -Os on one large generated
# function and seconds in simulation, so they are compiled without optimization. UNIT_OPT sets the
# level of every unit testbench instead.
# The unit testbenches that a mutant names compile each generated file on its own (--output-groups 0).
# Verilator otherwise concatenates them into one file per build job, so a mutant that changes one of
# them would miss ccache on all of them. The others keep the groups, which compile about a sixth faster.
mutant_benches=" $(awk -F'\t' 'NR > 1 {print $7}' dv/mutants/mutants.tsv 2>/dev/null | tr '\n' ' ') "

build_unit() {
  local name=$1; shift
  local dir=$build/unit/$name
  local opt=${UNIT_OPT:-}
  local flags=()
  [[ $mutant_benches == *" $name "* ]] && flags+=(--output-groups 0)
  [ -z "$opt" ] && [[ $large_unit_benches == *" $name "* ]] && opt=-O0
  [ -n "$opt" ] && flags+=(-MAKEFLAGS "OPT_FAST=$opt")
  mkdir -p "$dir"
  rm -f "$dir/obj/V$name"
  verilator "${vflags[@]}" "${flags[@]}" -j "${UNIT_BUILD_JOBS:-2}" "$@" --top-module "$name" -Mdir "$dir/obj" >"$logs/build_$name.log" 2>&1
}

run_one() {
  local name=$1 binary=$2 test_seed=$3; shift 3
  local log=$logs/${name}_$test_seed.log
  if [ ! -x "$binary" ]; then
    echo "FAIL $name seed=$test_seed: no binary (see $logs/build_*.log)" >"$results/${name}_$test_seed"
    return
  fi
  rm -f "$coverage_data/${name}_$test_seed.dat"
  local start=$SECONDS
  timeout 1800 "$binary" +verilator+rand+reset+2 +verilator+seed+"$test_seed" +seed="$test_seed" \
    +verilator+coverage+file+"$coverage_data/${name}_$test_seed.dat" "$@" >"$log" 2>&1
  local status=$?
  echo "run time: $((SECONDS - start)) s" >>"$log"
  echo "$variant $name $test_seed $((SECONDS - start))" >"$times/${name}_$test_seed"
  if [ $status -eq 0 ] && grep -q "^PASS" "$log"; then
    echo "PASS $name seed=$test_seed" >"$results/${name}_$test_seed"
  else
    local reason
    reason=$(grep -m1 -E "^FAIL|Assertion failed|%Error" "$log" | cut -c1-200)
    [ $status -eq 124 ] && reason="wall-clock time-out"
    echo "FAIL $name seed=$test_seed: exit $status ${reason:-no PASS line}" >"$results/${name}_$test_seed"
  fi
}

selected() { [ -z "$only" ] || [ "$only" = "$1" ]; }

# a job without a recorded time takes this priority, and a testbench build one above every job
untimed=100000000
build_priority=$((1000000000 + ${BUILD_PRIORITY:-0}))

# top-level testbench, built once per variant alongside the unit tests
tops=$(grep -vE '^\s*(#|$)' "dv/tests/$variant.list" 2>/dev/null || true)
tb=tb_$top
top_build=
if [ "$tops_on" != 1 ]; then
  :
elif [ ! -f "$filelist" ]; then
  echo "FAIL $top: no file list $filelist" >"$results/$top"
elif [ -z "$tops" ] || [ ! -f "$tb_sources" ]; then
  # a variant without top-level tests fails instead of passing on its unit tests alone
  if [ -z "$only" ] || [ "$only" = "$tb" ]; then
    echo "FAIL $tb: no top-level tests (dv/tests/$variant.list empty or $tb_sources missing)" \
      >"$results/$tb"
  fi
elif [ -z "$only" ] || echo "$tops" | awk '{print $1}' | grep -qx "$only"; then
  mkdir -p "$build/unit/$tb"
  # a failed build must not leave the binary of an earlier one to be run
  rm -f "$build/unit/$tb/obj/V$tb"
  take_slot "$build_priority" "$build_jobs"
  # shellcheck disable=SC2046
  verilator "${vflags[@]}" "${top_flags[@]}" -j "$build_jobs" $(cat "$tb_sources") --top-module "$tb" \
    -Mdir "$build/unit/$tb/obj" >"$logs/build_$tb.log" 2>&1 &
  top_build=$!
  release_slots
fi

# unit tests: name and extra sources per line
while read -r name sources; do
  case "$name" in ''|\#*) continue ;; esac
  [ "$units" = 1 ] || continue
  selected "$name" || continue
  take_slot "$untimed" 2
  # shellcheck disable=SC2086
  (build_unit "$name" $sources; run_one "$name" "$build/unit/$name/obj/V$name" "$seed") &
  release_slots
done < dv/tests/units.list

# top-level tests: name and seed per line, started longest first by the times of a recorded run
# a test without a recorded time starts before the others, since it may be a long one
ordered() {
  local record=/dev/null
  [ -f "$durations" ] && record=$durations
  awk -v variant="$variant" '
    NR == FNR {
      if ($0 ~ /^[[:space:]]*#/ || NF != 4) next
      key = $2 " " $3
      if ($1 == variant) { seconds[key] = $4; own[key] = 1 }
      else if (!(key in own)) seconds[key] = $4
      next
    }
    { key = $1 " " $2; print (key in seconds ? seconds[key] : untimed), FNR, $0 }
  ' untimed="$untimed" "$record" - <<<"$tops" | sort -s -k1,1gr -k2,2n | cut -d' ' -f1,3-
}

if [ -n "$top_build" ]; then
  wait "$top_build"
  started=" "
  while read -r priority name test_seed args; do
    selected "$name" || continue
    # a test listed with several seeds runs once at SEED when it is named
    if [ -n "$only" ]; then
      [[ $started == *" $name "* ]] && continue
      started="$started$name "
      test_seed=$seed
    fi
    take_slot "$priority"
    # shellcheck disable=SC2086
    run_one "$name" "$build/unit/$tb/obj/V$tb" "$test_seed" +TEST="$name" +DUMP="$build/dv/${name}_$test_seed.txt" $args \
      $plusargs &
    release_slots
  done < <(ordered)
fi
wait

# run times in the form of the durations record, longest first
cat "$times"/* 2>/dev/null | sort -k4,4nr >"$build/test/durations.txt"

# summary, with the failures the README lists as known
passed=0 failed=0 known=0
for result in "$results"/*; do
  [ -e "$result" ] || continue
  line=$(cat "$result")
  name=$(echo "$line" | awk '{print $2}')
  if [[ $line == PASS* ]]; then
    passed=$((passed + 1))
    echo "$line"
  elif grep -qxE "($variant:)?$name" dv/tests/known_failures.list 2>/dev/null; then
    known=$((known + 1))
    echo "KNOWN $line"
  else
    failed=$((failed + 1))
    echo "$line"
  fi
done
total=$((passed + failed + known))
if [ "$total" -eq 0 ]; then
  echo "no test ran"
  exit 1
fi
echo "known failures (listed in the README): $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

#!/usr/bin/env bash
# Bottom-up synthesis of one variant: elaborate it once, map every unit by
# its own flow run, map the glue with the units as black boxes, and time the
# stitched netlist in OpenSTA.
set -euo pipefail

top=$1
work=$2
repo=$(pwd)
jobs=${SYN_JOBS:-3}
read -r -a bases <<<"$SYN_UNITS"

flow() {
  local name=$1 home=$2
  shift 2
  TMPDIR=/tmp make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" \
    DESIGN_NAME="$name" FILE_LIST="$repo/$FILELIST" WORK_HOME="$home" NUM_CORES="$SYN_CORES" "$@"
}

results() {
  echo "$work/$2/results/asap7/$1/base"
}

# one unit from its split design, with its own timing report
unit() {
  local name=$1 status=0
  local log=$work/$name/flow.log
  if [ -n "$resume" ] && [ -s "$work/$name/report.txt" ]; then
    echo "synth: $name kept from the earlier run"
    return 0
  fi
  /usr/bin/time -f "$name elapsed_s=%e peak_kib=%M" -o "$work/$name/time.txt" \
    bash -c 'flow "$0" "$1" synth' "$name" "$work/$name" >"$log" 2>&1 || status=$?
  if grep -q synth_canonicalize "$log"; then
    echo "synth: $name was elaborated again by the flow, with its default parameters" >&2
    return 1
  fi
  if ((status == 0)); then
    flow "$name" "$work/$name" run RUN_SCRIPT="$repo/syn/unit_timing.tcl" \
      UNIT_REPORT="$work/$name/report.txt" UNIT_LEVELS=1 >>"$log" 2>&1 || status=$?
  fi
  if ((status != 0)); then
    echo "synth: $name failed, see $log" >&2
    tail -5 "$log" >&2
    return 1
  fi
  echo "synth: $name done, $(cat "$work/$name/time.txt")"
}

# With SYN_RESUME set, a run stopped part way is taken up again from its split design: the flow's
# own make skips what is up to date, and a unit with a timing report is kept as it is.
resume=${SYN_RESUME:-}
if [ -n "$resume" ] && [ ! -s "$work/split/units.txt" ]; then
  echo "synth: nothing to resume in $work" >&2
  exit 1
fi

SECONDS=0
if [ -z "$resume" ]; then
  mkdir -p "$work/split"
  echo "synth: elaborating $top"
  flow "$top" "$work/full" do-yosys-canonicalize >"$work/full.log" 2>&1 ||
    { tail -20 "$work/full.log"; exit 1; }

  DESIGN_NAME=$top SPLIT_INPUT=$(results "$top" full)/1_1_yosys_canonicalize.rtlil SPLIT_DIR=$work/split \
    SPLIT_UNITS="${bases[*]}" yosys -q -l "$work/split.log" -c syn/split_units.tcl >/dev/null ||
    { tail -20 "$work/split.log"; exit 1; }
fi
mapfile -t units <"$work/split/units.txt"

# the split design stands in for the flow's own elaboration, so it is put
# in place after the flow's other inputs to keep it up to date
place() {
  local module=$1 name=$2
  flow "$module" "$work/$name" yosys-dependencies >/dev/null
  cp "$work/split/$module/1_1_yosys_canonicalize.rtlil" "$(results "$module" "$name")/"
}
if [ -z "$resume" ]; then
  for name in "${units[@]}"; do
    place "$name" "$name"
  done
  place "$top" glue
fi

# largest units first, at most $jobs runs at once
echo "synth: ${#units[@]} units, $jobs at a time"
export -f flow unit
export work repo resume
status=0
for name in "${units[@]}"; do
  echo "$(stat -c %s "$work/split/$name/1_1_yosys_canonicalize.rtlil") $name"
done | sort -rn | awk '{print $2}' |
  xargs -P "$jobs" -I{} bash -c 'unit {}' || status=1

# the glue is mapped flat, since the flow's hierarchy pass cannot weigh the unit black boxes
flow "$top" "$work/glue" do-yosys SYNTH_HIERARCHICAL=0 >"$work/glue/flow.log" 2>&1 ||
  { tail -20 "$work/glue/flow.log"; exit 1; }
((status == 0)) || { echo "synth: a unit failed, the variant is not timed" >&2; exit 1; }

# the stitched netlist at both corners, with each unit as buffered by its timing run
netlists=$(results "$top" glue)/1_2_yosys.v
for name in "${units[@]}"; do
  netlists+=" $(results "$name" "$name")/1_3_repaired.v"
done
wc_libs=$(flow "$top" "$work/glue" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
bc_libs=$(flow "$top" "$work/glue" print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
/usr/bin/time -f "sta elapsed_s=%e peak_kib=%M" -o "$work/sta_time.txt" \
  env DESIGN_NAME="$top" UNITS="${units[*]}" NETLISTS="$netlists" WC_LIBS="$wc_libs" BC_LIBS="$bc_libs" SDC_FILE="$repo/syn/constraint.sdc" \
  UNIT_REPORT="$work/report.txt" sta -no_init -exit syn/variant_timing.tcl >"$work/sta.log" 2>&1 ||
  { tail -20 "$work/sta.log"; exit 1; }
cat "$work"/*/time.txt "$work/sta_time.txt"
echo "synth: $top bottom up in ${SECONDS} s"
bash syn/unit_summary.sh "$work/report.txt" "$top"

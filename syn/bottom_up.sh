#!/usr/bin/env bash
# Bottom-up synthesis of one variant: elaborate and split it, map every unit by
# its own flow run and write its timing model, map the glue with the units as
# black boxes, and time the glue with the models in OpenSTA. SYN_UNITS_ONLY=1
# stops after the units of SYN_UNITS.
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

# the split design stands in for the flow's own elaboration, so it is put
# in place after the flow's other inputs to keep it up to date
place() {
  local module=$1 name=$2
  flow "$module" "$work/$name" yosys-dependencies >/dev/null
  cp "$work/split/$module/1_1_yosys_canonicalize.rtlil" "$(results "$module" "$name")/"
}

# Yosys numbers private names with one counter over the whole variant, names a
# module shared by several units after the first instance it met, and numbers
# ports in the order it found them, so a change in one unit alters all three in
# the others. Split designs are compared with these left out, as sorted lines.
canonical() {
  grep -v '^autoidx' "$1" |
    sed -E 's/\$[^ ]*\$[0-9]+/$private/g; s/(__[A-Za-z0-9_]+)\$[^ ]*/\1/g; s/(input|output|inout) [0-9]+ /\1 /' |
    sort
}

# the flow settings and timing scripts a result was made with
scripts() {
  cat "$repo"/syn/{config.mk,unit_timing.tcl,timing_report.tcl,unit_model.tcl}
}

# a result is kept while the split design, the constraints and the scripts it
# was made from are unchanged
kept() {
  local module=$1 name=$2 product=$3
  [ -s "$work/$name/$product" ] &&
    cmp -s <(scripts) "$work/$name/scripts.txt" &&
    cmp -s "$repo/syn/constraint.sdc" "$(results "$module" "$name")/1_2_yosys.sdc" &&
    cmp -s <(canonical "$work/split/$module/1_1_yosys_canonicalize.rtlil") \
      <(canonical "$(results "$module" "$name")/1_1_yosys_canonicalize.rtlil")
}

# the unit's boundary timing at both corners, from its repaired netlist
model() {
  local name=$1
  mkdir -p "$work/$name/model"
  /usr/bin/time -f "$name model elapsed_s=%e peak_kib=%M" -o "$work/$name/model/time.txt" \
    env DESIGN_NAME="$name" NETLIST="$(results "$name" "$name")/1_3_repaired.v" MODEL_DIR="$work/$name/model" \
    SDC_FILE="$repo/syn/constraint.sdc" sta -no_init -exit "$repo/syn/unit_model.tcl" >"$work/$name/model/model.log" 2>&1 ||
    { echo "synth: $name model failed, see $work/$name/model/model.log" >&2; grep -v "^Warning" "$work/$name/model/model.log" | tail -5 >&2; return 1; }
}

# one unit from its split design, with its own timing report and model
unit() {
  local name=$1 status=0
  local log=$work/$name/flow.log
  if kept "$name" "$name" report.txt; then
    if [ ! -s "$work/$name/model/${name}_hold.txt" ]; then
      model "$name" || return 1
    fi
    echo "synth: $name kept from the earlier run"
    return 0
  fi
  rm -rf "${work:?}/$name"
  place "$name" "$name"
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
  model "$name" || return 1
  scripts >"$work/$name/scripts.txt"
  echo "synth: $name done, $(cat "$work/$name/time.txt")"
}

# With SYN_RESUME set, the variant is elaborated and split again, and a unit
# or glue result whose split design is unchanged is kept.
resume=${SYN_RESUME:-}
if [ -n "$resume" ] && [ ! -s "$work/split/units.txt" ]; then
  echo "synth: nothing to resume in $work" >&2
  exit 1
fi

SECONDS=0
rm -rf "$work/full" "$work/split"
mkdir -p "$work/split"
echo "synth: elaborating $top"
flow "$top" "$work/full" do-yosys-canonicalize >"$work/full.log" 2>&1 ||
  { tail -20 "$work/full.log"; exit 1; }
DESIGN_NAME=$top SPLIT_INPUT=$(results "$top" full)/1_1_yosys_canonicalize.rtlil SPLIT_DIR=$work/split \
  SPLIT_UNITS="${bases[*]}" yosys -q -l "$work/split.log" -c syn/split_units.tcl >/dev/null ||
  { tail -20 "$work/split.log"; exit 1; }
mapfile -t units <"$work/split/units.txt"

# the corners' libraries, as the flow reads them
WC_LIBS=$(flow "$top" "$work/full" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
BC_LIBS=$(flow "$top" "$work/full" print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
export WC_LIBS BC_LIBS

# largest units first, at most $jobs runs at once
echo "synth: ${#units[@]} units, $jobs at a time"
export -f flow results place scripts canonical kept model unit
export work repo resume
status=0
for name in "${units[@]}"; do
  echo "$(stat -c %s "$work/split/$name/1_1_yosys_canonicalize.rtlil") $name"
done | sort -rn | awk '{print $2}' |
  xargs -P "$jobs" -I{} bash -c 'unit {}' || status=1

# a run for unit netlists alone ends before the glue
if [ -n "${SYN_UNITS_ONLY:-}" ]; then
  ((status == 0)) || exit 1
  echo "synth: ${units[*]} of $top in ${SECONDS} s"
  exit 0
fi

# the glue is mapped flat, since the flow's hierarchy pass cannot weigh the unit black boxes
glue=$(results "$top" glue)/1_2_yosys.v
if kept "$top" glue "results/asap7/$top/base/1_2_yosys.v"; then
  echo "synth: glue kept from the earlier run"
else
  rm -rf "$work/glue"
  place "$top" glue
  flow "$top" "$work/glue" do-yosys SYNTH_HIERARCHICAL=0 >"$work/glue/flow.log" 2>&1 ||
    { tail -20 "$work/glue/flow.log"; exit 1; }
  scripts >"$work/glue/scripts.txt"
fi
((status == 0)) || { echo "synth: a unit failed, the variant is not timed" >&2; exit 1; }

# the glue at both corners, with each unit as its timing model
/usr/bin/time -f "sta elapsed_s=%e peak_kib=%M" -o "$work/sta_time.txt" \
  env DESIGN_NAME="$top" UNITS="${units[*]}" NETLIST="$glue" WORK="$work" SDC_FILE="$repo/syn/constraint.sdc" \
  UNIT_REPORT="$work/report.txt" sta -no_init -exit syn/variant_timing.tcl >"$work/sta.log" 2>&1 ||
  { grep -v "^Warning" "$work/sta.log" | tail -20; exit 1; }
for name in "${units[@]}"; do
  cat "$work/$name/time.txt" "$work/$name/model/time.txt"
done
cat "$work/sta_time.txt"
echo "synth: $top bottom up in ${SECONDS} s"
for name in "${units[@]}"; do
  bash syn/unit_summary.sh "$work/$name/report.txt" "$name" >"$work/$name/summary.txt" || status=1
  head -3 "$work/$name/summary.txt"
done
bash syn/unit_summary.sh "$work/report.txt" "$top" || status=1
exit $status

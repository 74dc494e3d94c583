# job slots of the test and mutant runners, sourced with jobs and poll set
#
# A runner starts a job only while it has fewer than $jobs running. When SLOT_POOL names a folder of
# lock files (slot.1, slot.2, ...), every job also holds one of them while it runs, so runners that
# share the folder share its cores. Of the runners waiting on a full pool, the one with the highest
# priority takes the next free locks, with ties to the lowest process id, and it takes all the locks it
# asks for at once or none.

held_slots=()

# unit testbenches with one large generated function, which both runners treat apart
large_unit_benches=" tb_mrb_cache tb_mrb_fetch tb_mrb_fetch_slots tb_mrb_rowlock "

first_in_line() {
  local priority=$1 marker other pid
  for marker in "$SLOT_POOL"/wait.*; do
    [ -e "$marker" ] || continue
    pid=${marker##*.}
    [ "$pid" = "$BASHPID" ] && continue
    if ! kill -0 "$pid" 2>/dev/null; then
      rm -f "$marker"
      continue
    fi
    other=$(cat "$marker" 2>/dev/null) || continue
    [ -n "$other" ] || continue
    if [ "$other" -gt "$priority" ] || { [ "$other" -eq "$priority" ] && [ "$pid" -lt "$BASHPID" ]; }; then
      return 1
    fi
  done
}

# waits for a slot, or for count locks of the pool, held until release_slots
take_slot() {
  local priority=${1:-0} count=${2:-1} locks lock fd
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep "$poll"; done
  [ -n "${SLOT_POOL:-}" ] || return 0
  locks=("$SLOT_POOL"/slot.*)
  [ "$count" -le ${#locks[@]} ] || count=${#locks[@]}
  echo "$priority" >"$SLOT_POOL/wait.$BASHPID"
  while true; do
    if first_in_line "$priority"; then
      for lock in "${locks[@]}"; do
        exec {fd}>"$lock"
        if flock -n "$fd"; then
          held_slots+=("$fd")
          [ ${#held_slots[@]} -lt "$count" ] || break
        else
          exec {fd}>&-
        fi
      done
      [ ${#held_slots[@]} -lt "$count" ] || break

      # Give back a partial set. A waiter that kept part of its locks after a higher priority arrived would
      # hold what that one needs, which on a pool of two deadlocks the first two-slot steps of .ci/run.
      release_slots
    fi
    sleep "$poll"
  done
  rm -f "$SLOT_POOL/wait.$BASHPID"
}

# the job started last keeps the locks, and the runner lets go of its copies
release_slots() {
  local fd
  for fd in "${held_slots[@]}"; do exec {fd}>&-; done
  held_slots=()
}

# a pool of one lock file per core
make_pool() {
  local folder=$1 count=$2 i
  rm -rf "$folder"
  mkdir -p "$folder"
  for ((i = 1; i <= count; i++)); do : >"$folder/slot.$i"; done
}

#!/usr/bin/env bash
# =============================================================================
# run_case.sh : one top-level run, its line and its result file
# =============================================================================
# With --sim only the simulation runs, and with --check only the checks of an
# earlier --sim run, so that a check that reads another run's output can wait
# for that simulation alone.
set -u

phase=all
case ${1:-} in
  --sim | --check)
    phase=${1#--}
    shift
    ;;
esac
name=$1
sim=$2
case_dir=$3
out_dir=$4
shift 4

mkdir -p "$out_dir"
result=$out_dir/result
log=$out_dir/tb.log
state=$out_dir/sim.status
rm -f "$result"

# simulation
run_sim() {
  local seed code
  seed=$(sed -n -E 's/^seed[[:space:]]*=[[:space:]]*([0-9]+).*/\1/p' "$case_dir/case.cfg")
  timeout "$TB_TIMEOUT" "$sim" +case_dir="$case_dir" +verilator+rand+reset+2 \
    +verilator+seed+"${seed:-1}" "$@" > "$log" 2>&1
  code=$?
  if grep -q '^TB RESULT: PASS' "$log"; then
    [ $code -eq 0 ] && return 0
    reason="simulator exit $code"
    return 1
  fi
  reason=$(sed -n -E 's/^TB RESULT: FAIL [^ ]* \((.*)\)$/\1/p' "$log" | head -1)
  [ $code -eq 124 ] && reason="wall-clock timeout"
  [ -n "$reason" ] ||
    reason="simulator exit $code: $(grep -m1 -o '%Error.*' "$log" | cut -c1-110)"
  return 1
}

if [ "$phase" != check ]; then
  rm -f "$state"
  [ $# -eq 0 ] && rm -f "$out_dir/out.hex"
  start=$(date +%s)
  status=PASS
  reason=""
  if [ ! -f "$case_dir/generated" ]; then
    status=FAIL
    reason="case generation failed"
  elif ! run_sim "$@"; then
    status=FAIL
  fi
  printf '%s %d %s\n' "$status" "$start" "$reason" > "$state"
  [ "$phase" = sim ] && exit 0
fi

# outcome of the simulation
if ! { read -r status start reason < "$state"; } 2>/dev/null; then
  status=FAIL
  start=$(date +%s)
  reason="no simulation result"
fi
failed=()
[ "$status" = PASS ] || failed+=("sim:$reason")

# Checks of a case run on whatever output the simulation left, so that a
# failed simulation still shows which figures it missed.
check() {
  local kind=$1 log=$2
  shift 2
  "$PYTHON" -m "$@" "$case_dir" > "$log" 2>&1 && return 0
  local line
  line=$(tail -1 "$log")
  line=${line#FAIL "$case_dir": }
  while [ -n "$line" ]; do
    failed+=("$kind:${line%%; *}")
    [ "$line" = "${line#*; }" ] && break
    line=${line#*; }
  done
}

if [ $# -eq 0 ] && { [ "$status" = PASS ] || [ -f "$out_dir/out.hex" ]; }; then
  if grep -Eq '^mode[[:space:]]*=[[:space:]]*metric' "$case_dir/case.cfg"; then
    check metric "$out_dir/check.log" zb_model.check
  fi
  # every case run, bit-true or metric, keeps its windows in the ISI-free zone
  check window "$out_dir/window.log" zb_model.check_window
fi
seconds=$(($(date +%s) - start))

# Every failed check must be listed for the run, within its figure, for the
# run to count as a known failure.
verdict=$(printf '%s\n' "${failed[@]}" |
  "$PYTHON" "$(dirname "$0")/known_failing.py" "$TB_KNOWN" "$name") || {
  verdict=FAIL
  failed+=("known list: unreadable entry for $name")
}
status=$(head -1 <<< "$verdict")
notes=$(tail -n +2 <<< "$verdict" | paste -sd ';' | sed 's/;/; /g')
detail=$(printf '%s; ' "${failed[@]}")
detail=${detail%; }
case $status in
  PASS) printf 'PASS  %-32s (%d s)\n' "$name" "$seconds" ;;
  STALE)
    printf 'PASS  %-32s listed as known failing but passes, entry to be removed (%d s)\n' \
      "$name" "$seconds"
    ;;
  KNOWN) printf 'KNOWN %-32s %s%s (%d s)\n' "$name" "$detail" "${notes:+ [$notes]}" "$seconds" ;;
  *) printf 'FAIL  %-32s %s%s (%d s)\n' "$name" "$detail" "${notes:+ [$notes]}" "$seconds" ;;
esac
if [ "$status" = STALE ]; then
  printf 'PASS %d stale\n' "$seconds" > "$result"
else
  printf '%s %d\n' "$status" "$seconds" > "$result"
fi

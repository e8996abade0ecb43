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

if [ "$status" = PASS ] && [ $# -eq 0 ] &&
  grep -Eq '^mode[[:space:]]*=[[:space:]]*metric' "$case_dir/case.cfg"; then
  if ! "$PYTHON" -m zb_model.check "$case_dir" > "$out_dir/check.log" 2>&1; then
    status=FAIL
    reason="metric check: $(tail -1 "$out_dir/check.log")"
  fi
fi

# every case run, bit-true or metric, keeps its windows in the ISI-free zone
if [ "$status" = PASS ] && [ $# -eq 0 ] &&
  ! "$PYTHON" -m zb_model.check_window "$case_dir" > "$out_dir/window.log" 2>&1; then
  status=FAIL
  reason="window check: $(tail -1 "$out_dir/window.log")"
fi
seconds=$(($(date +%s) - start))

# line and result, a known failure marked as such
why=$(sed -n -E "s/^$name[[:space:]]+//p" "$TB_KNOWN" 2>/dev/null | head -1)
if [ -n "$why" ]; then
  printf '%-5s %-32s %s [known: %s] (%d s)\n' "$status" "$name" "$reason" "$why" "$seconds"
  status=KNOWN
elif [ "$status" = PASS ]; then
  printf 'PASS  %-32s (%d s)\n' "$name" "$seconds"
else
  printf 'FAIL  %-32s %s (%d s)\n' "$name" "$reason" "$seconds"
fi
printf '%s %d\n' "$status" "$seconds" > "$result"

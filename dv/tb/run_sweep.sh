#!/usr/bin/env bash
# =============================================================================
# run_sweep.sh : cold acquisition sweep and its figure
# =============================================================================
# With --summary the cases of an earlier run are only counted again.
set -u

summary_only=0
if [ "${1:-}" = "--summary" ]; then
  summary_only=1
  shift
fi
sweep=$1
sim=$2
out=$3
jobs=$4
target=${SWEEP_TARGET_PCT:-95}

# one case: generation, run, metric and window checks
run_one() {
  local name=$1 dir=$out/$1
  mkdir -p "$dir"
  if "$PYTHON" -m zb_model.cases "$out/yaml/$name.yaml" "$dir" > "$dir/cases.log" 2>&1; then
    touch "$dir/generated"
  fi
  dv/tb/run_case.sh "$name" "$sim" "$dir" "$dir"
}

if [ $summary_only -eq 0 ]; then
  rm -rf "$out"
  mkdir -p "$out/yaml"
  "$PYTHON" -m zb_model.cases --expand "$sweep" "$out/yaml" || exit 1
  export -f run_one
  export out sim
  ls "$out/yaml" | sed 's/\.yaml$//' | xargs -P "$jobs" -I{} bash -c 'run_one {}'
fi
names=$(ls "$out/yaml" | sed 's/\.yaml$//')

# figure: first valid data symbol within two frames of the first P1
total=0
within=0
echo "--------------------------------------------------------------------------"
for name in $names; do
  total=$((total + 1))
  dir=$out/$name
  beat=$(grep -m1 -o 'first data beat at input sample [0-9]*, [0-9.]* frames' "$dir/tb.log" 2>/dev/null |
    sed -n -E 's/.*, ([0-9.]+) frames/\1/p')
  valid=$("$PYTHON" -m zb_model.check_acq "$dir" 2>/dev/null | tail -1)
  frames=$(echo "$valid" | sed -n -E 's/^first valid data symbol ([0-9.]+) frames.*/\1/p')
  checked=$(cut -d' ' -f1 "$dir/result" 2>/dev/null)
  if [ -n "$frames" ] && awk -v f="$frames" 'BEGIN { exit !(f <= 2.0) }'; then
    within=$((within + 1))
    printf '      %-16s first data beat %s, first valid data symbol %s frames after the first P1, run %s\n' \
      "$name" "${beat:-none}" "$frames" "${checked:-none}"
  else
    why=$(sed -n -E 's/^TB RESULT: FAIL [^ ]* \((.*)\)$/run failed (\1)/p' "$dir/tb.log" 2>/dev/null)
    printf 'MISS  %-16s first data beat %s, %s, %s\n' "$name" "${beat:-none}" "${valid:-no result}" \
      "${why:-run ${checked:-none}}"
  fi
done
pct=$(awk -v a="$within" -v b="$total" 'BEGIN { printf "%.1f", 100 * a / b }')
echo "first valid data symbol within two frames of the first P1: $within of $total cases ($pct percent)," \
  "target $target percent"
awk -v a="$within" -v b="$total" -v t="$target" 'BEGIN { exit !(100 * a >= t * b) }'

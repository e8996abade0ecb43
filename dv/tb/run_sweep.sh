#!/usr/bin/env bash
# =============================================================================
# run_sweep.sh : cold acquisition sweep and its figure
# =============================================================================
set -u

sweep=$1
sim=$2
out=$3
jobs=$4
target=${SWEEP_TARGET_PCT:-95}

rm -rf "$out"
mkdir -p "$out/yaml"
"$PYTHON" -m zb_model.cases --expand "$sweep" "$out/yaml" || exit 1

# one case: generation, run, metric and window checks
run_one() {
  local name=$1 dir=$out/$1
  mkdir -p "$dir"
  if "$PYTHON" -m zb_model.cases "$out/yaml/$name.yaml" "$dir" > "$dir/cases.log" 2>&1; then
    touch "$dir/generated"
  fi
  dv/tb/run_case.sh "$name" "$sim" "$dir" "$dir"
}
export -f run_one
export out sim

names=$(ls "$out/yaml" | sed 's/\.yaml$//')
printf '%s\n' $names | xargs -P "$jobs" -I{} bash -c 'run_one {}'

# figure: first data beat within two frames of the first P1
total=0
within=0
echo "--------------------------------------------------------------------------"
for name in $names; do
  total=$((total + 1))
  log=$out/$name/tb.log
  line=$(grep -m1 -o 'first data beat at input sample [0-9]*, [0-9.]* frames' "$log" 2>/dev/null)
  frames=$(echo "$line" | sed -n -E 's/.*, ([0-9.]+) frames/\1/p')
  checked=$(cut -d' ' -f1 "$out/$name/result" 2>/dev/null)
  if [ -n "$frames" ] && awk -v f="$frames" 'BEGIN { exit !(f <= 2.0) }'; then
    within=$((within + 1))
    printf '%-16s first data %s frames after the first P1, run %s\n' "$name" "$frames" "${checked:-none}"
  else
    if [ -n "$frames" ]; then
      why="first data $frames frames after the first P1"
    else
      why=$(grep -m1 -o 'no data beat within [0-9]* frames' "$log" 2>/dev/null)
      [ -n "$why" ] ||
        why=$(sed -n -E 's/^TB RESULT: FAIL [^ ]* \((.*)\)$/no data beat before the run ended (\1)/p' "$log" 2>/dev/null)
    fi
    printf 'MISS  %-16s %s, run %s\n' "$name" "${why:-no data beat logged}" "${checked:-none}"
  fi
done
pct=$(awk -v a="$within" -v b="$total" 'BEGIN { printf "%.1f", 100 * a / b }')
echo "first data beat within two frames of the first P1: $within of $total cases ($pct percent), target $target percent"
awk -v a="$within" -v b="$total" -v t="$target" 'BEGIN { exit !(100 * a >= t * b) }'

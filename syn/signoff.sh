#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."

build=${1:-small}
out=build/signoff/$build
commit=$(git rev-parse --short HEAD)$(git diff --quiet HEAD -- rtl syn tools || echo ' with local changes')
mkdir -p "$out"
rm -f "$out"/*.log "$out"/summary.txt

# Results of an earlier run are removed, so that a step never reads a stale input.
rm -rf "build/syn/$build" "build/pnr/$build" "build/equiv/$build" "build/gls/$build"

steps=(synth layout equiv gls xstart)
declare -A label=(
  [synth]="synthesis"
  [layout]="layout, routed with no DRC violation and no negative slack"
  [equiv]="routed netlist equivalent to the RTL"
  [gls]="gate-level test from a random state"
  [xstart]="gate-level start from unknown values"
)

# STEPS
# Every step runs even when an earlier one fails, so that one run reports all
# of them. A step that finds no input from the one before fails.
status=0
rows=()
for step in "${steps[@]}"; do
  start=$SECONDS
  echo "sign-off: $step of the $build build, log in $out/$step.log"
  if make --no-print-directory "$step-$build" >"$out/$step.log" 2>&1; then
    verdict=PASS
  else
    verdict=FAIL
    status=1
  fi
  minutes=$(awk -v s=$((SECONDS - start)) 'BEGIN { printf "%.1f", s / 60 }')
  rows+=("$(printf '%-5s %-7s %6s min  %s' "$verdict" "$step" "$minutes" "${label[$step]}")")
done

# SUMMARY
{
  echo "sign-off of the $build build at $commit"
  printf '%s\n' "${rows[@]}"
  if [ $status -eq 0 ]; then echo "sign-off: PASS"; else echo "sign-off: FAIL"; fi
} >"$out/summary.txt"

[ -f build/pnr/$build/summary.txt ] && cat build/pnr/$build/summary.txt
cat "$out/summary.txt"
exit $status

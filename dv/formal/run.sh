#!/usr/bin/env bash
# Runs every SymbiYosys proof of dv/formal/proofs.list and prints one line per proof.
set -u
cd "$(dirname "$0")"
root=$(cd ../.. && pwd)

list=${1:-proofs.list}
out=$root/${FORMAL_OUT:-build/formal}
jobs=${JOBS:-3}
limit=${FORMAL_TIMEOUT:-240}

# shellcheck source=dv/known_issues.sh
. "$root/dv/known_issues.sh"

# TOOLS
missing=0
for tool in sby yosys yosys-abc yosys-smtbmc bitwuzla timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: $tool is not on PATH" >&2
    missing=1
  fi
done
if ! known_load; then
  echo "formal: dv/known_issues.list does not parse" >&2
  missing=1
fi
if [ $missing -ne 0 ] || [ ! -f "$list" ]; then
  [ -f "$list" ] || echo "formal: no proof list $list" >&2
  echo "0 passed, 1 failed"
  exit 2
fi

mkdir -p "$out"
rm -f "$out"/*.result

# RUNS
# Each proof writes its verdict to a result file, so that the summary below
# also catches a proof that was killed before it could report.
run_one() {
  local name=$1 config=$2 task=$3 kind=$4
  local dir=$out/$name start status verdict
  start=$(date +%s)
  local args=(-f -d "$dir" "$config")
  [ "$task" != - ] && args+=("$task")
  timeout "$limit" sby "${args[@]}" >"$out/$name.log" 2>&1
  status=$?
  verdict=$(grep -o 'DONE ([A-Z]*' "$out/$name.log" | tail -1 | cut -d'(' -f2)
  if [ $status -eq 124 ]; then
    verdict=TIMEOUT
  elif [ -z "$verdict" ]; then
    verdict=ERROR
  fi
  echo "$verdict $name $kind $(($(date +%s) - start)) s" >"$out/$name.result"
}

running=0
while read -r name config task kind; do
  case $name in '' | '#'*) continue ;; esac
  run_one "$name" "$config" "$task" "$kind" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done <"$list"
wait

# SUMMARY
passed=0
failed=0
bad=0
while read -r name config task kind; do
  case $name in '' | '#'*) continue ;; esac
  reason=$(known_reason "formal_$name")
  result=$out/$name.result
  if [ ! -f "$result" ]; then
    echo "NORUN $name no result, see $out/$name.log"
    failed=$((failed + 1))
    bad=1
    continue
  fi
  read -r verdict _ rest <"$result"
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    if [ -n "$reason" ]; then
      echo "PASS $name $rest (listed as a known issue, it now passes)"
    else
      echo "PASS $name $rest"
    fi
  else
    failed=$((failed + 1))
    if [ "$verdict" = FAIL ] && [ -n "$reason" ]; then
      echo "FAIL $name $rest (known issue: $reason)"
    else
      echo "$verdict $name $rest, see $out/$name.log"
      bad=1
    fi
  fi
done <"$list"

echo "$passed passed, $failed failed"
exit $bad

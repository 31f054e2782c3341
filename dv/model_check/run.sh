#!/usr/bin/env bash
set -u

here=$(cd "$(dirname "$0")" && pwd)
out=${MODEL_OUT:-build/model}
limit=${MODEL_LIMIT:-300}
threads=${MODEL_THREADS:-2}
mkdir -p "$out"

for tool in rumur gcc timeout awk; do
  command -v "$tool" > /dev/null || { echo "model: $tool not found"; exit 1; }
done

# name  model  expect  overrides (NAME=VALUE of the model's constants)
# A fault run breaks one rule of the design, and its verifier must report an error.
runs=(
  "proto_reset   pln_queue_proto pass"
  "proto_shared  pln_queue_proto pass NumSq=2 NumCid=2 FwCommands=false"
  "proto_two_fw  pln_queue_proto pass NumSq=2 NumCid=1"
  "cpl_pipe      pln_cpl_pipe    pass"
  "proto_fault1  pln_queue_proto fail Fault=1"
  "proto_fault2  pln_queue_proto fail Fault=2"
  "proto_fault3  pln_queue_proto fail Fault=3"
  "proto_fault4  pln_queue_proto fail Fault=4"
  "proto_fault5  pln_queue_proto fail Fault=5"
  "proto_fault6  pln_queue_proto fail Fault=6"
  "pipe_fault1   pln_cpl_pipe    fail Fault=1"
  "pipe_fault2   pln_cpl_pipe    fail Fault=2"
  "pipe_deadlock pln_cpl_pipe    fail Fault=1 PostRoomCheck=false"
)

failed=0
printf '%-14s %-8s %12s %9s  %s\n' run result states seconds check
for line in "${runs[@]}"; do
  read -r name model expect overrides <<< "$line"
  src="$out/$name.m"
  cp "$here/$model.m" "$src"
  for pair in $overrides; do
    key=${pair%%=*}
    value=${pair#*=}
    grep -qE "^  $key: " "$src" || { echo "model: $model has no constant $key"; exit 1; }
    sed -i -E "s/^(  $key: )[^;]*;/\1$value;/" "$src"
  done

  if ! rumur --threads "$threads" --pack-state off --output "$out/$name.c" "$src" > "$out/$name.gen" 2>&1 ||
     ! gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc" 2>&1; then
    printf '%-14s %-8s\n' "$name" "BUILD"
    failed=1
    continue
  fi

  start=$(date +%s%N)
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
  code=$?
  seconds=$(awk -v a="$start" -v b="$(date +%s%N)" 'BEGIN { printf "%.1f", (b - a) / 1e9 }')
  states=$(grep -oE '^[[:space:]]*[0-9]+ states,' "$out/$name.log" | grep -oE '[0-9]+' | tail -1)
  check=$(grep -m1 -E 'Assertion failed|invariant .* failed|liveness property|deadlock|undefined value|out-of-range' \
            "$out/$name.log" | sed -E 's/^[[:space:]]+//; s/[^ ]*\.m:[0-9.-]+: //; s/:$//')

  if [ "$code" -eq 124 ]; then
    result=TIMEOUT
  elif [ "$code" -eq 0 ] && grep -q 'No error found' "$out/$name.log"; then
    result=pass
  elif grep -q 'error(s) found' "$out/$name.log"; then
    result=fail
  else
    result=CRASH
  fi

  verdict=$result
  if [ "$result" != "$expect" ]; then
    verdict="$result!"
    failed=1
  fi
  printf '%-14s %-8s %12s %9.1f  %s\n' "$name" "$verdict" "${states:--}" "$seconds" "$check"
done

if [ "$failed" -ne 0 ]; then
  echo "model: a run did not end as expected (marked !), logs in $out"
  exit 1
fi
echo "model: all runs ended as expected"

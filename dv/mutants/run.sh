#!/usr/bin/env bash
# Runs the mutants of dv/mutants/table.rst, all or by unit and row id, each on its own copy of the tree.
set -u
cd "$(dirname "$0")/../.."

record=0
rev=
names=()
while [ $# -gt 0 ]; do
  case $1 in
    --record) record=1 ;;
    --rev)
      rev=$2
      shift
      ;;
    *) names+=("$1") ;;
  esac
  shift
done

out=${MUTANT_OUT:-build/mutants}
jobs=${JOBS:-$(nproc)}
wall=${MUTANT_TIMEOUT:-900}
table=dv/mutants/table.py

if [ -z "${SIM:-}" ]; then
  echo "mutants: SIM is not set (the simulator command prefix)" >&2
  echo "0 passed, 1 failed"
  exit 2
fi
read -r -a sim_cmd <<<"$SIM"

mapfile -t rows < <(python3 "$table" rows "${names[@]}")
if [ ${#rows[@]} -eq 0 ]; then
  echo "mutants: no rows for ${names[*]:-any unit}" >&2
  echo "0 passed, 1 failed"
  exit 2
fi

# SNAPSHOT
# Other work goes on in the tree, so every copy and the baseline come from one snapshot.
# With --rev the design is taken from that commit, to keep edits in progress out.
rm -rf "$out"
mkdir -p "$out/base"
cp -r dv "$out/base/"
if [ -n "$rev" ]; then
  git archive "$rev" rtl | tar -x -C "$out/base" || exit 2
else
  cp -r rtl "$out/base/"
fi

# Runs one test in a copy and prints pass, fail, no start or timeout.
run_test() {
  local dir=$1 log=$2
  shift 2
  local name=$1 build=$2 seed=${3:-1} unit=${1#unit_} rc
  (
    cd "$dir" || exit 99
    if [[ $name == unit_* ]]; then
      local seed_opt=()
      # shellcheck disable=SC2059
      read -r -a seed_opt <<<"$(printf -- "${SIM_SEED_FMT:-+seed=%s}" "$seed")"
      timeout "$wall" "${sim_cmd[@]}" -f "dv/unit/$unit/files.f" --top "tb_$unit" "+seed=$seed" \
        "${seed_opt[@]}"
    else
      local init=()
      if [ -n "${SIM_RANDOM_INIT_FMT:-}" ]; then
        # shellcheck disable=SC2059
        read -r -a init <<<"$(printf -- "$SIM_RANDOM_INIT_FMT" "$seed")"
      fi
      timeout "$wall" "${sim_cmd[@]}" -f "rtl/pln_$build.f" -f dv/tb/tb.f \
        $(ls dv/model/*.c | grep -v selftest) --top tb "${init[@]}" "+test=$name" "+seed=$seed"
    fi
  ) >"$log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    echo timeout
    return
  fi

  # A run that never reached the testbench's own output did not start.
  local started passed
  if [[ $name == unit_* ]]; then
    started="^($unit: [0-9]+ passed, [0-9]+ failed|(PASS|FAIL) tb_$unit)"
    passed="^($unit: [0-9]+ passed, 0 failed|PASS tb_$unit)\$"
  else
    started="^tb: test $name seed "
    passed="^tb: TEST PASSED $name\$"
  fi
  if ! grep -Eq "$started" "$log"; then
    echo "no start"
  elif [ $rc -eq 0 ] && grep -Eq "$passed" "$log"; then
    echo pass
  else
    echo fail
  fi
}

# The mutant's own design must still pass the open front end, or it is no build.
builds_ok() {
  local dir=$1 test=$2 build
  read -r _ build _ <<<"$test"
  [[ $test == unit_* ]] && build=large
  (cd "$dir" && slang -f "rtl/pln_$build.f" --top pln_top -q) >"$dir/build.log" 2>&1
}

# BASELINE
declare -A base
mapfile -t tests < <(printf '%s\n' "${rows[@]}" | awk -F'\t' '$3 !~ /^(equivalent|proved)/ {print $4}' | sort -u)
for test in "${tests[@]}"; do
  key=${test// /_}
  (
    if builds_ok "$out/base" "$test"; then
      run_test "$out/base" "$out/base/$key.log" $test >"$out/base/$key.verdict"
    else
      echo "no build" >"$out/base/$key.verdict"
    fi
  ) &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
wait
for test in "${tests[@]}"; do
  key=${test// /_}
  base[$key]=$(cat "$out/base/$key.verdict")
  [ "${base[$key]}" = pass ] || echo "mutants: unmutated $test gives ${base[$key]}, see $out/base/$key.log" >&2
done

# MUTANTS
one_mutant() {
  local id=$1 test=$2 key=${2// /_}
  local dir=$out/$id verdict
  if [ "${base[$key]}" != pass ]; then
    echo "baseline fails" >"$out/$id.result"
    return
  fi
  mkdir -p "$dir"
  cp -r "$out/base/rtl" "$out/base/dv" "$dir/"
  if ! python3 "$table" apply "$id" "$dir" >"$dir/apply.log" 2>&1; then
    echo "line gone" >"$out/$id.result"
    return
  fi
  if ! builds_ok "$dir" "$test"; then
    echo "no build" >"$out/$id.result"
    return
  fi
  verdict=$(run_test "$dir" "$dir/test.log" $test)
  case $verdict in
    pass) echo survived ;;
    fail) echo killed ;;
    *) echo "$verdict" ;;
  esac >"$out/$id.result"
}

# A row proved equivalent by a tool is proved again on every run.
prove_row() {
  local id=$1
  MUTANT_OUT="$out/prove" dv/mutants/prove.sh "$id" $rev >"$out/$id.prove.log" 2>&1
  case $? in
    0) echo proved ;;
    3) echo "line gone" ;;
    *) echo "not proved" ;;
  esac >"$out/$id.result"
}

waived=0
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit result test <<<"$row"
  if [[ $result == equivalent* ]]; then
    waived=$((waived + 1))
    continue
  fi
  if [[ $result == proved* ]]; then
    prove_row "$id" &
  else
    one_mutant "$id" "$test" &
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
wait

# REPORT
passed=0
failed=0
dropped=0
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit result test <<<"$row"
  if [[ $result == equivalent* ]]; then
    printf '%-3s %-7s %-16s %s (%s)\n' "$id" "$unit" "waived" "$test" "$result"
    continue
  fi
  verdict=$(cat "$out/$id.result" 2>/dev/null || echo "no result")
  case $verdict in
    killed | proved) passed=$((passed + 1)) ;;
    "line gone" | "no build") dropped=$((dropped + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  printf '%-3s %-7s %-16s %s\n' "$id" "$unit" "$verdict" "$test"
  [ $record = 1 ] && [ "$verdict" != proved ] && python3 "$table" record "$id" "$verdict"
done

if [ $waived -gt 2 ]; then
  echo "mutants: $waived rows are waived as equivalent, at most 2 may be" >&2
  failed=$((failed + waived - 2))
fi
[ $dropped -gt 0 ] && echo "mutants: $dropped rows do not build or lost their line, and leave the table"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

#!/usr/bin/env bash
# Runs every line of a test list (name build seed [plusargs]) with the simulator in $SIM.
set -u
cd "$(dirname "$0")/.."

list=${1:-dv/tests.list}
lists=${FILELIST_DIR:-rtl}
tb_list=${TB_FILELIST:-dv/tb/tb.f}
out=${REGRESS_OUT:-build/tb/regress}
[[ $out == /* ]] || out=$PWD/$out
jobs=${JOBS:-$(nproc)}
read -r -a vl_opts <<<"${VL_BUILD_OPTS:-}"

if [ -z "${SIM:-}" ]; then
  echo "regress: SIM is not set (the simulator command prefix)" >&2
  echo "0 passed, 1 failed"
  exit 2
fi
if [ ! -f "$list" ]; then
  echo "regress: no test list $list" >&2
  echo "0 passed, 1 failed"
  exit 2
fi
# shellcheck source=dv/known_issues.sh
. dv/known_issues.sh
if ! known_load; then
  echo "regress: dv/known_issues.list does not parse" >&2
  echo "0 passed, 1 failed"
  exit 2
fi

mkdir -p "$out"
rm -f "$out"/*.result
model_src=$(ls dv/model/*.c | grep -v selftest)

# The model is C99, and a simulator that builds C++ gets it as a library.
model_lib() {
  local dir=$out/model
  mkdir -p "$dir"
  rm -f "$dir"/*.o "$dir"/libpln_model.a
  for src in $model_src; do
    gcc -O2 -std=c99 -fPIC -c "$src" -o "$dir/$(basename "$src" .c).o" || return 1
  done
  ar rcs "$dir/libpln_model.a" "$dir"/*.o
}
read -r -a sim_cmd <<<"$SIM"
verilator=0
[ "$(basename "${sim_cmd[0]}")" = verilator ] && verilator=1

# One build per file list when the simulator compiles ahead of the run. A
# build is redone when its options or any source changed since its stamp.
build_current() {
  local dir=$1
  [ -f "$dir/.stamp" ] && [ "$(cat "$dir/.stamp")" = "${VL_BUILD_OPTS:-}" ] &&
    [ -z "$(find rtl dv/tb dv/tests dv/unit dv/model -newer "$dir/.stamp" -type f | head -1)" ]
}

# Verilator turns the sources into C++ here, one build per process. The C++ is
# compiled later by one make for every build.
verilate() {
  local name=$1 dir=$2
  shift 2
  rm -f "$dir/.stamp"
  "${sim_cmd[@]}" --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    "${vl_opts[@]}" "$@" -Mdir "$dir" >"$out/build_$name.log" 2>&1
}

run_one() {
  local name=$1 build=$2 seed=$3
  local extra=()
  read -r -a extra <<<"${4:-}"
  local log=$out/${name}_${build}_${seed}.log
  # A build with extra options may write coverage, and each run gets its own file.
  local vl_run=()
  [ ${#vl_opts[@]} -gt 0 ] && vl_run=("+verilator+coverage+file+$out/${name}_${build}_${seed}.dat")
  local start=$SECONDS rc
  # Unit testbenches: a line "unit_<unit> - <seed>" runs dv/unit/<unit>.
  if [ "${name#unit_}" != "$name" ]; then
    local unit=${name#unit_} verdict=FAIL
    if [ $verilator = 1 ]; then
      timeout 900 "$out/vl_unit_$unit/Vtb_$unit" "+seed=$seed" "+verilator+seed+$seed" "${vl_run[@]}" >"$log" 2>&1
      rc=$?
      if [ $rc -eq 0 ] && grep -Eq "^($unit: [0-9]+ passed, 0 failed|PASS tb_$unit)\$" "$log" &&
        ! grep -q '%Error' "$log"; then verdict=PASS; fi
      echo "$verdict $name $build $seed $((SECONDS - start))s $log" >"$out/${name}_${build}_${seed}.result"
      return
    fi
    local seed_opt=()
    # shellcheck disable=SC2059
    read -r -a seed_opt <<<"$(printf -- "${SIM_SEED_FMT:-+seed=%s}" "$seed")"
    timeout 900 "${sim_cmd[@]}" -f "dv/unit/$unit/files.f" --top "tb_$unit" "+seed=$seed" \
      "${seed_opt[@]}" >"$log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && grep -Eq "^($unit: [0-9]+ passed, 0 failed|PASS tb_$unit)\$" "$log"; then verdict=PASS; fi
    echo "$verdict $name $build $seed $((SECONDS - start))s $log" >"$out/${name}_${build}_${seed}.result"
    return
  fi
  if [ ! -f "$lists/pln_$build.f" ]; then
    echo "NORUN $name $build $seed no file list $lists/pln_$build.f" >"$out/${name}_${build}_${seed}.result"
    return
  fi
  if [ $verilator = 1 ]; then
    timeout 900 "$out/vl_$build/Vtb" "+test=$name" "+seed=$seed" "+verilator+seed+$seed" \
      +verilator+error+limit+100 +verilator+rand+reset+2 "${vl_run[@]}" "${extra[@]}" >"$log" 2>&1
  else
    local init=()
    if [ -n "${SIM_RANDOM_INIT_FMT:-}" ]; then
      # shellcheck disable=SC2059
      read -r -a init <<<"$(printf -- "$SIM_RANDOM_INIT_FMT" "$seed")"
    fi
    timeout "${SIM_TIMEOUT:-900}" "${sim_cmd[@]}" -f "$lists/pln_$build.f" -f "$tb_list" $model_src --top tb \
      "${init[@]}" "+test=$name" "+seed=$seed" "${extra[@]}" >"$log" 2>&1
  fi
  rc=$?
  local verdict=FAIL
  # Verilator goes on after a failed assertion under its error limit and still
  # exits with 0, so its own error lines fail the run.
  if [ $rc -eq 0 ] && grep -q "^tb: TEST PASSED $name\$" "$log" &&
    { [ $verilator = 0 ] || ! grep -q '%Error' "$log"; }; then verdict=PASS; fi
  echo "$verdict $name $build $seed $((SECONDS - start))s $log" >"$out/${name}_${build}_${seed}.result"
}

mapfile -t runs < <(grep -v '^\s*\(#\|$\)' "$list")

if [ $verilator = 1 ]; then
  if ! model_lib; then
    echo "regress: the model does not compile" >&2
    echo "0 passed, ${#runs[@]} failed"
    exit 2
  fi
  builds=$(printf '%s\n' "${runs[@]}" | awk '$2 != "-" {print $2}' | sort -u)
  units=$(printf '%s\n' "${runs[@]}" | awk '$1 ~ /^unit_/ {sub(/^unit_/, "", $1); print $1}' | sort -u)

  # The builds are verilated side by side, at most JOBS at a time, and one make
  # then compiles all of them, so JOBS compilers stay busy until the last
  # build is linked.
  rm -f "$out"/build_*.failed
  targets=()
  verilating=0
  for build in $builds; do
    [ -f "$lists/pln_$build.f" ] || continue
    dir=$out/vl_$build
    targets+=("$build:$dir:Vtb")
    build_current "$dir" && [ -x "$dir/Vtb" ] && continue
    # Every build is compiled without optimization, because the tests are
    # coroutines that take several times as long to compile at -Os.
    { verilate "$build" "$dir" -f "$lists/pln_$build.f" -f "$tb_list" \
      "$out/model/libpln_model.a" --top-module tb -CFLAGS -O0 ||
      touch "$out/build_$build.failed"; } &
    verilating=$((verilating + 1))
    if [ $verilating -ge "$jobs" ]; then
      wait -n
      verilating=$((verilating - 1))
    fi
  done
  for unit in $units; do
    dir=$out/vl_unit_$unit
    targets+=("unit_$unit:$dir:Vtb_$unit")
    build_current "$dir" && [ -x "$dir/Vtb_$unit" ] && continue
    { verilate "unit_$unit" "$dir" -f "dv/unit/$unit/files.f" --top-module "tb_$unit" \
      -o "Vtb_$unit" -CFLAGS -O0 || touch "$out/build_unit_$unit.failed"; } &
    verilating=$((verilating + 1))
    if [ $verilating -ge "$jobs" ]; then
      wait -n
      verilating=$((verilating - 1))
    fi
  done
  wait

  {
    echo "all:"
    for target in "${targets[@]}"; do
      IFS=: read -r name dir binary <<<"$target"
      [ -f "$out/build_$name.failed" ] && continue
      build_current "$dir" && [ -x "$dir/$binary" ] && continue
      echo "all: $name"
      echo "$name:"
      # A failed make is run once more, because under -j Verilator's objects
      # can read its precompiled header while it is still being written.
      printf '\t+$(MAKE) -C %s -f %s.mk >>%s 2>&1 || $(MAKE) -C %s -f %s.mk >>%s 2>&1 || touch %s\n' \
        "$dir" "$binary" "$out/build_$name.log" "$dir" "$binary" "$out/build_$name.log" \
        "$out/build_$name.failed"
      printf '\tprintf %%s "%s" >%s\n' "${VL_BUILD_OPTS:-}" "$dir/.stamp.new"
    done
  } >"$out/builds.mk"
  make -s -j "$jobs" -f "$out/builds.mk" all
  for target in "${targets[@]}"; do
    IFS=: read -r name dir _ <<<"$target"
    [ -f "$dir/.stamp.new" ] && [ ! -f "$out/build_$name.failed" ] && mv "$dir/.stamp.new" "$dir/.stamp"
    if [ -f "$out/build_$name.failed" ]; then
      echo "regress: build $name failed, see $out/build_$name.log" >&2
      echo "0 passed, ${#runs[@]} failed"
      exit 2
    fi
  done
  # REGRESS_BUILD_ONLY builds ahead, and a later regression with the same
  # options reuses the builds.
  if [ -n "${REGRESS_BUILD_ONLY:-}" ]; then
    echo "regress: builds ready in $out"
    exit 0
  fi
fi

running=0
for line in "${runs[@]}"; do
  read -r name build seed extra <<<"$line"
  run_one "$name" "$build" "${seed:-1}" "$extra" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

passed=0
failed=0
bad=0
for line in "${runs[@]}"; do
  read -r name build seed _ <<<"$line"
  result=$out/${name}_${build}_${seed:-1}.result
  if [ ! -f "$result" ]; then
    echo "NORUN $name $build ${seed:-1} no result"
    failed=$((failed + 1))
    bad=1
    continue
  fi
  read -r verdict _ _ _ rest <"$result"
  reason=$(known_reason "$name")
  case $verdict in
    PASS)
      passed=$((passed + 1))
      if [ -n "$reason" ]; then
        echo "PASS $name $build ${seed:-1} $rest (listed as a known issue, it now passes)"
      else
        echo "PASS $name $build ${seed:-1} $rest"
      fi
      ;;
    FAIL)
      failed=$((failed + 1))
      if [ -n "$reason" ]; then
        echo "FAIL $name $build ${seed:-1} $rest (known issue: $reason)"
      else
        echo "FAIL $name $build ${seed:-1} $rest"
        bad=1
      fi
      ;;
    *)
      failed=$((failed + 1))
      echo "$(cat "$result")"
      bad=1
      ;;
  esac
done

echo "$passed passed, $failed failed"
exit $bad

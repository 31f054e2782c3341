#!/usr/bin/env bash
# Line and branch coverage of rtl/ over a test list, built and run under Verilator.
set -u
cd "$(dirname "$0")/.."

list=${1:-dv/tests.list}
out=${COVERAGE_OUT:-build/cov}
exclusions=dv/coverage_exclusions
target=90

mkdir -p "$out/regress"
rm -f "$out"/regress/*.dat "$out"/*.dat

# Every exclusion must name a file, a line or range, and a reason.
if [ -f "$exclusions" ] &&
  grep -v '^\s*\(#\|$\)' "$exclusions" | grep -Evq '^rtl/[^ ]+:[0-9]+(-[0-9]+)? +[^ ]'; then
  echo "coverage: every line of $exclusions needs file:line[-line] and a reason" >&2
  exit 2
fi

# REGRESSION
REGRESS_OUT=$out/regress VL_BUILD_OPTS="--coverage-line --coverage-user" SIM=verilator \
  dv/regress.sh "$list" | tee "$out/regress.log"
regress_rc=${PIPESTATUS[0]}

# MERGE
shopt -s nullglob
runs=("$out"/regress/*.dat)
if [ ${#runs[@]} -eq 0 ]; then
  echo "coverage: no run wrote coverage data" >&2
  exit 2
fi
verilator_coverage --write "$out/merged.dat" "${runs[@]}" || exit 2
for build in large small; do
  build_runs=("$out"/regress/*_"${build}"_*.dat)
  [ ${#build_runs[@]} -gt 0 ] && verilator_coverage --write "$out/$build.dat" "${build_runs[@]}"
done
rm -rf "$out/annotate"
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" >/dev/null

# REPORT
# An RTL point counts once however many instances hold it, and is hit when any
# instance hit it. Covergroup bins and cover properties are listed after it.
report() {
  awk -v target=$target -v brief="${2:-}" -v exclusions="$exclusions" -v missed="${3:-/dev/null}" '
    BEGIN {
      while ((getline line < exclusions) > 0) {
        if (line ~ /^[ \t]*(#|$)/) continue
        split(line, words, " ")
        split(words[1], where, ":")
        split(where[2], range, "-")
        excluded_file[++excluded] = where[1]
        excluded_first[excluded] = range[1]
        excluded_last[excluded] = range[2] == "" ? range[1] : range[2]
      }
    }

    /^C / {
      count = $NF
      text = $0
      sub(/^C \047/, "", text)
      sub(/\047 [0-9]+$/, "", text)
      n = split(text, fields, "\001")
      delete key
      for (i = 2; i <= n; i++) {
        split(fields[i], pair, "\002")
        key[pair[1]] = pair[2]
      }
      file = key["f"]

      # Cover points
      if (key["t"] == "covergroup" || key["t"] == "user") {
        group = key["t"] == "user" ? "cover property" : key["page"]
        sub(/^v_covergroup\//, "", group)
        bins[group]++
        if (count > 0) bins_hit[group]++
        else missed_bins[key["h"]] = 1
        next
      }

      # RTL lines and branches
      if (file !~ /^rtl\// || file ~ /^rtl\/(chk|macros)\//) next
      if (key["t"] != "line" && key["t"] != "branch") next
      for (i = 1; i <= excluded; i++)
        if (file == excluded_file[i] && key["l"] + 0 >= excluded_first[i] + 0 && key["l"] + 0 <= excluded_last[i] + 0) next
      point = file ":" key["l"] " " key["t"] " " key["o"] " " key["n"]
      hits[point] += count
      type[point] = key["t"]
      unit = file
      sub(/^rtl\//, "", unit)
      sub(/\/.*$/, "", unit)
      sub(/\.sv$/, "", unit)
      unit_of[point] = unit
    }

    END {
      for (point in hits) {
        u = unit_of[point]
        t = type[point]
        units[u] = 1
        total[u, t]++
        total["all", t]++
        if (hits[point] > 0) { covered[u, t]++; covered["all", t]++ }
        else print point | "sort -V > " missed
      }
      for (bin in missed_bins) print "bin " bin | "sort -V > " missed
      close("sort -V > " missed)
      if (brief == "") {
        printf "%-14s %18s %18s\n", "unit", "lines", "branches"
        for (u in units) printf "%s", show(u) | "sort"
        close("sort")
      }
      printf "%s", show("all")
      if (brief == "" && length(bins) > 0) {
        printf "\n%-22s %s\n", "cover points", "bins hit"
        for (group in bins) printf "%-22s %4d/%4d\n", group, bins_hit[group], bins[group] | "sort"
        close("sort")
      }
      if (pct("all", "line") < target || pct("all", "branch") < target) exit 1
    }

    function pct(u, t) { return total[u, t] ? 100 * covered[u, t] / total[u, t] : 100 }
    function show(u) {
      return sprintf("%-14s %5d/%5d %5.1f%% %5d/%5d %5.1f%%\n", (brief != "" ? brief : u == "all" ? "total" : u), \
        covered[u, "line"], total[u, "line"], pct(u, "line"), \
        covered[u, "branch"], total[u, "branch"], pct(u, "branch"))
    }
  ' "$1"
}

{
  echo "Line and branch coverage of rtl/, both builds and the unit testbenches (target $target%)"
  report "$out/merged.dat" "" "$out/missed.txt"
  target_rc=$?
  echo
  for build in large small; do
    [ -f "$out/$build.dat" ] && report "$out/$build.dat" "$build"
  done
  exit $target_rc
} | tee "$out/report.txt"
target_rc=${PIPESTATUS[0]}

echo "coverage: report in $out/report.txt, points not hit in $out/missed.txt, annotated sources in $out/annotate"
if [ "$regress_rc" -ne 0 ]; then
  echo "coverage: the regression failed" >&2
  exit 1
fi
if [ "$target_rc" -ne 0 ]; then
  echo "coverage: below the $target% target" >&2
  exit 1
fi

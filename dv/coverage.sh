#!/usr/bin/env bash
# Line and branch coverage of rtl/ over a test list, built and run under Verilator.
set -u
cd "$(dirname "$0")/.."

# With --build the Verilator builds are made and nothing is run.
build_only=
if [ "${1:-}" = --build ]; then
  build_only=1
  shift
fi
list=${1:-dv/tests.list}
out=${COVERAGE_OUT:-build/cov}
exclusions=dv/coverage_exclusions
target=90

mkdir -p "$out/regress"
rm -f "$out"/regress/*.dat "$out"/*.dat "$out"/report.txt "$out"/missed.txt

if [ ! -f "$list" ]; then
  echo "coverage: no test list $list" >&2
  exit 2
fi

# shellcheck source=dv/known_issues.sh
. dv/known_issues.sh
if ! known_issues >"$out/known_issues.txt"; then
  echo "coverage: dv/known_issues.list does not parse" >&2
  exit 2
fi

# Every exclusion must name a file, a line or range, and a reason.
if [ -f "$exclusions" ] &&
  grep -v '^\s*\(#\|$\)' "$exclusions" | grep -Evq '^rtl/[^ ]+:[0-9]+(-[0-9]+)? +[^ ]'; then
  echo "coverage: every line of $exclusions needs file:line[-line] and a reason" >&2
  exit 2
fi

# REGRESSION
vl_opts="--coverage-line --coverage-user dv/coverage.vlt"
if [ -n "$build_only" ]; then
  REGRESS_OUT=$out/regress VL_BUILD_OPTS=$vl_opts SIM=verilator REGRESS_BUILD_ONLY=1 \
    dv/regress.sh "$list"
  exit
fi
REGRESS_OUT=$out/regress VL_BUILD_OPTS=$vl_opts SIM=verilator dv/regress.sh "$list" |
  tee "$out/regress.log"
regress_rc=${PIPESTATUS[0]}

# MERGE
# Every run of the list must have written its data, and a failed run writes none.
runs=()
large_runs=()
small_runs=()
lost=0
while read -r name build seed _; do
  dat=$out/regress/${name}_${build}_${seed:-1}.dat
  if [ ! -f "$dat" ]; then
    echo "coverage: no data from $name $build ${seed:-1}" >&2
    lost=$((lost + 1))
    continue
  fi
  runs+=("$dat")
  case $build in
    large) large_runs+=("$dat") ;;
    small) small_runs+=("$dat") ;;
  esac
done < <(grep -v '^\s*\(#\|$\)' "$list")
if [ ${#runs[@]} -eq 0 ]; then
  echo "coverage: no run wrote coverage data" >&2
  exit 2
fi

# The merges run side by side, and the annotated sources are written while
# the report is made.
merges=()
verilator_coverage --write "$out/merged.dat" "${runs[@]}" &
merges+=($!)
if [ ${#large_runs[@]} -gt 0 ]; then
  verilator_coverage --write "$out/large.dat" "${large_runs[@]}" &
  merges+=($!)
fi
if [ ${#small_runs[@]} -gt 0 ]; then
  verilator_coverage --write "$out/small.dat" "${small_runs[@]}" &
  merges+=($!)
fi
merge_rc=0
for pid in "${merges[@]}"; do
  wait "$pid" || merge_rc=2
done
[ $merge_rc -eq 0 ] || exit 2
rm -rf "$out/annotate"
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" >/dev/null &
annotate=$!

# REPORT
# A line counts when a point names it in its source lines (S), and is hit when
# any point or instance holding it was hit. Verilator gives the arms of an if
# or case with statements on every side as line points (o if, elsif, else,
# case) and only an if with an empty side as branch points, so both count as
# branches. Continuous assignments carry no point unless they hold a ?: arm.
report() {
  awk -v target=$target -v brief="${2:-}" -v exclusions="$exclusions" -v missed="${3:-/dev/null}" \
    -v known="$out/known_issues.txt" '
    BEGIN {
      # A cover point listed as a known issue (cover_<point>) is reported but
      # does not fail the target.
      while ((getline line < known) > 0) {
        split(line, entry, "\t")
        if (entry[1] ~ /^cover_/) known_cover[substr(entry[1], 7)] = entry[2]
      }
      while ((getline line < exclusions) > 0) {
        if (line ~ /^[ \t]*(#|$)/) continue
        split(line, words, " ")
        split(words[1], where, ":")
        split(where[2], range, "-")
        excluded_text[++excluded] = words[1]
        excluded_file[excluded] = where[1]
        excluded_first[excluded] = range[1] + 0
        excluded_last[excluded] = range[2] == "" ? range[1] + 0 : range[2] + 0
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
      # Ignore bins are written as points too, and count for nothing. A cover
      # property counts once for its checker, whichever instance hit it.
      if (key["t"] == "covergroup") {
        if (key["bin_type"] == "ignore" || key["bin_type"] == "illegal") next
        group = key["page"]
        sub(/^v_covergroup\//, "", group)
        cover_add(group, key["h"], count)
        next
      }
      if (key["t"] == "user") {
        group = key["page"]
        sub(/^v_user\//, "", group)
        cover_add("cover property", group "." key["o"], count)
        next
      }

      # RTL lines and branches
      if (file !~ /^rtl\// || file ~ /^rtl\/(chk|macros)\//) next
      if (key["t"] != "line" && key["t"] != "branch") next
      unit = file
      sub(/^rtl\//, "", unit)
      sub(/\/.*$/, "", unit)
      sub(/\.sv$/, "", unit)

      spans = split(key["S"], span, ",")
      for (s = 1; s <= spans; s++) {
        ends = split(span[s], bound, "-")
        first = bound[1] + 0
        last = ends > 1 ? bound[2] + 0 : first
        for (l = first; l <= last; l++) {
          if (is_excluded(file, l)) continue
          add(file ":" l " line", unit, "line", count)
        }
      }

      if (key["t"] == "branch" || key["o"] != "block") {
        if (is_excluded(file, key["l"] + 0)) next
        add(file ":" key["l"] " " key["o"] " column " key["n"] " branch", unit, "branch", count)
      }
    }

    END {
      for (i = 1; i <= excluded; i++)
        if (!excluded_used[i]) {
          print "coverage: exclusion " excluded_text[i] " holds no point" > "/dev/stderr"
          failed = 1
        }
      for (point in hits) {
        u = unit_of[point]
        t = type[point]
        units[u] = 1
        total[u, t]++
        total["all", t]++
        if (hits[point] > 0) { covered[u, t]++; covered["all", t]++ }
        else print point | "sort -V > " missed
      }
      for (point in cover_group) {
        group = cover_group[point]
        bins[group]++
        if (cover_hits[point] > 0) {
          bins_hit[group]++
          if (brief == "" && (point in known_cover))
            print "coverage: cover " point " is listed as a known issue, and it is now hit" > "/dev/stderr"
        } else if (point in known_cover) {
          print "cover " point " (known issue)" | "sort -V > " missed
          if (brief == "")
            print "coverage: cover " point " not hit (known issue: " known_cover[point] ")" > "/dev/stderr"
        } else {
          print "cover " point | "sort -V > " missed
          cover_missed++
        }
      }
      close("sort -V > " missed)
      if (!total["all", "line"] || !total["all", "branch"]) {
        print "coverage: no RTL line or branch point in the data" > "/dev/stderr"
        exit 2
      }
      if (brief == "") {
        printf "%-14s %18s %18s\n", "unit", "lines", "branches"
        for (u in units) printf "%s", show(u) | "sort"
        close("sort")
      }
      printf "%s", show("all")
      if (brief == "" && length(bins) > 0) {
        printf "\n%-22s %s\n", "covergroup", "bins hit"
        for (group in bins)
          if (group != "cover property")
            printf "%-22s %4d/%4d\n", group, bins_hit[group], bins[group] | "sort"
        close("sort")
        printf "\n%-40s %s\n", "cover property", "hits"
        for (point in cover_group)
          if (cover_group[point] == "cover property")
            printf "%-40s %d\n", point, cover_hits[point] | "sort"
        close("sort")
      }
      if (failed) exit 2
      status = 0
      if (pct("all", "line") < target || pct("all", "branch") < target) status += 1
      if (brief == "" && cover_missed) status += 4
      exit status
    }

    function cover_add(group, point, count) {
      cover_hits[point] += count
      cover_group[point] = group
    }

    function is_excluded(f, l,    i) {
      for (i = 1; i <= excluded; i++)
        if (f == excluded_file[i] && l >= excluded_first[i] && l <= excluded_last[i]) {
          excluded_used[i] = 1
          return 1
        }
      return 0
    }
    function add(point, u, t, c) {
      hits[point] += c
      type[point] = t
      unit_of[point] = u
    }
    function pct(u, t) { return total[u, t] ? 100 * covered[u, t] / total[u, t] : 100 }
    function cell(u, t) {
      if (!total[u, t]) return sprintf("%18s", "-")
      return sprintf("%5d/%5d %5.1f%%", covered[u, t], total[u, t], pct(u, t))
    }
    function show(u) {
      return sprintf("%-14s %s %s\n", (brief != "" ? brief : u == "all" ? "total" : u), cell(u, "line"), cell(u, "branch"))
    }
  ' "$1"
}

{
  echo "Line and branch coverage of rtl/, both builds and the unit testbenches (target $target%)"
  report "$out/merged.dat" "" "$out/missed.txt"
  target_rc=$?
  echo
  for build in large small; do
    if [ -f "$out/$build.dat" ]; then
      report "$out/$build.dat" "$build" || [ $? -eq 1 ] || target_rc=2
    fi
  done
  exit $target_rc
} | tee "$out/report.txt"
target_rc=${PIPESTATUS[0]}

if ! wait "$annotate"; then
  echo "coverage: the annotated sources were not written" >&2
  exit 2
fi
echo "coverage: report in $out/report.txt, points not hit in $out/missed.txt, annotated sources in $out/annotate"
if [ "$regress_rc" -ne 0 ] || [ $lost -ne 0 ]; then
  echo "coverage: the regression failed, so the figures above are incomplete" >&2
  exit 1
fi
if [ "$target_rc" -eq 2 ] || [ "$target_rc" -gt 5 ]; then
  echo "coverage: the report is not complete" >&2
  exit 2
fi
if [ $((target_rc & 1)) -ne 0 ]; then
  echo "coverage: below the $target% target" >&2
fi
if [ $((target_rc & 4)) -ne 0 ]; then
  echo "coverage: cover points not hit, listed in $out/missed.txt" >&2
fi
[ "$target_rc" -eq 0 ] || exit 1

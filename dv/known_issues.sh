# Reader of dv/known_issues.list, sourced by the regression, formal and coverage scripts.
# shellcheck shell=bash

known_issues_list=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)/known_issues.list

# Prints every entry as "name<TAB>reason". A line without a reason or a name
# listed twice fails the whole list, so that no entry is silently dropped.
known_issues() {
  [ -f "$known_issues_list" ] || return 0
  awk -v list="$known_issues_list" '
    /^[ \t]*(#|$)/ { next }
    NF < 2 { printf "%s:%d: %s has no reason\n", list, NR, $1 > "/dev/stderr"; bad = 1; next }
    $1 in seen { printf "%s:%d: %s is listed twice\n", list, NR, $1 > "/dev/stderr"; bad = 1; next }
    {
      name = $1
      seen[name] = 1
      sub(/^[ \t]*[^ \t]+[ \t]+/, "")
      sub(/[ \t]+$/, "")
      print name "\t" $0
    }
    END { exit bad ? 2 : 0 }' "$known_issues_list"
}

declare -A known_reasons=()

known_load() {
  local entries name reason
  entries=$(known_issues) || return 2
  while IFS=$'\t' read -r name reason; do
    [ -n "$name" ] && known_reasons[$name]=$reason
  done <<<"$entries"
  return 0
}

known_reason() {
  printf '%s' "${known_reasons[$1]:-}"
}

#!/usr/bin/env bash
# Fails unless every output of pln_top is checked by tb_xcheck or listed as data.
set -eu
cd "$(dirname "$0")/../.."

top=rtl/pln_top.sv
checker=dv/gls/tb_xcheck.sv
data_list=dv/gls/data_outputs.list

# Port names of the given direction in a module's header.
ports() {
  sed -n "/^module $2\b/,/^);/p" "$1" |
    sed -n "s/^ *$3 *logic *\(\[[^]]*\]\)\{0,1\} *\([A-Za-z_][A-Za-z_0-9]*\).*/\2/p" | sort
}

outputs=$(ports $top pln_top output)
inputs=$(ports $checker tb_xcheck input | grep -vx 'clk\|rst_n' || true)
checked=$(sed -n 's/^ *`XCHECK_KNOWN\(_WITH\)\{0,1\}(\([a-z_0-9]*, *\)\{0,1\}\([a-z_0-9]*\)).*/\3/p' $checker | sort)
data=$(grep -v '^#' $data_list | grep -v '^ *$' | sort)

if [ -z "$outputs" ] || [ -z "$inputs" ] || [ -z "$checked" ] || [ -z "$data" ]; then
  echo "check_outputs: could not read the ports of $top, the ports or checks of $checker, or $data_list" >&2
  exit 1
fi

# COMPARE
status=0
report() {
  [ -z "$2" ] && return
  echo "check_outputs: $1:" $2 >&2
  status=1
}
report "inputs of $checker not checked exactly once" \
  "$(comm -3 <(echo "$inputs") <(echo "$checked" | uniq) | tr -d '\t'; echo "$checked" | uniq -d)"
report "outputs both checked and listed as data" "$(comm -12 <(echo "$inputs") <(echo "$data"))"
report "outputs listed twice as data" "$(echo "$data" | uniq -d)"
report "outputs of pln_top neither checked by $checker nor listed in $data_list" \
  "$(comm -23 <(echo "$outputs") <(sort -u <(echo "$inputs") <(echo "$data")))"
report "names that are not outputs of pln_top" \
  "$(comm -13 <(echo "$outputs") <(sort -u <(echo "$inputs") <(echo "$data")))"

[ $status -eq 0 ] && echo "check_outputs: $(echo "$inputs" | wc -l) control outputs checked, $(echo "$data" | wc -l) data outputs listed"
exit $status

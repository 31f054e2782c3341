#!/usr/bin/env bash
# Proves a waived mutant equal to the design with eqy, once for each build in dv/mutants/eqy/row<ID>_*.eqy.
set -u
cd "$(dirname "$0")/../.."
root=$PWD

id=${1:?usage: prove.sh ID [COMMIT]}
rev=${2:-}
configs=(dv/mutants/eqy/row"${id}"_*.eqy)
if [ ! -f "${configs[0]}" ]; then
  echo "prove: no eqy set-up for row $id" >&2
  exit 2
fi

out=build/mutants/prove/$id
rm -rf "$out"
mkdir -p "$out/gold" "$out/gate"
for side in gold gate; do
  if [ -n "$rev" ]; then
    git archive "$rev" rtl | tar -x -C "$out/$side" || exit 2
  else
    cp -r rtl "$out/$side/"
  fi
done
if ! python3 dv/mutants/table.py apply "$id" "$out/gate" >/dev/null; then
  echo "prove: the line of row $id is gone" >&2
  exit 2
fi

status=0
for config in "${configs[@]}"; do
  name=$(basename "$config" .eqy)
  if (cd "$out" && eqy -f "$root/$config" -d "$name" >"$name.log" 2>&1); then
    echo "$name: equivalent"
  else
    echo "$name: not proved, see $out/$name.log"
    status=1
  fi
done
exit $status

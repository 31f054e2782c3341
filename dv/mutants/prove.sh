#!/usr/bin/env bash
# Proves a mutant equal to the design with each eqy set-up or SymbiYosys job of its row in dv/mutants/eqy.
set -u
cd "$(dirname "$0")/../.."
root=$PWD

id=${1:?usage: prove.sh ID [COMMIT]}
rev=${2:-}
shopt -s nullglob
configs=(dv/mutants/eqy/row"${id}"_*.eqy dv/mutants/eqy/row"${id}"_*.sby)
harness=(dv/mutants/eqy/row"${id}"_*.sv)
shopt -u nullglob
if [ ${#configs[@]} -eq 0 ]; then
  echo "prove: no proof set-up for row $id" >&2
  exit 2
fi

out=${MUTANT_OUT:-build/mutants/prove}/$id
rm -rf "$out"
mkdir -p "$out/gold" "$out/gate"
for side in gold gate; do
  if [ -n "$rev" ]; then
    git archive "$rev" rtl | tar -x -C "$out/$side" || exit 2
  else
    cp -r rtl "$out/$side/"
  fi
done
# A row whose line is gone has nothing left to prove, and leaves the table.
if ! python3 dv/mutants/table.py apply "$id" "$out/gate" >/dev/null; then
  echo "prove: the line of row $id is gone" >&2
  exit 3
fi
[ ${#harness[@]} -gt 0 ] && cp "${harness[@]}" "$out/"

status=0
for config in "${configs[@]}"; do
  name=$(basename "${config%.*}")
  case $config in
    *.eqy) cmd=(eqy -f "$root/$config" -d "$name") ;;
    *) cmd=(sby -f -d "$name" "$root/$config") ;;
  esac
  if (cd "$out" && "${cmd[@]}" >"$name.log" 2>&1); then
    echo "$name: equivalent"
  else
    echo "$name: not proved, see $out/$name.log"
    status=1
  fi
done
exit $status

#!/usr/bin/env bash
# Runs lint, test, elab, formal, mutants and coverage, overlapping the targets that leave cores idle.
set -u
cd "$(dirname "$0")/.."

# Lint, elaboration, the proofs and the Verilator builds of coverage keep
# few cores busy most of the time, so they run beside the regression and the
# mutants. Coverage starts once they are done and reuses the builds. A
# failure in either group fails the run. The regression and the mutants run
# at a lower priority, because each proof has a wall-clock limit and the
# simulations would otherwise take its cores.
side_log=$(mktemp)
{
  side_rc=0
  make lint elab formal || side_rc=1
  dv/coverage.sh --build || true
  exit $side_rc
} >"$side_log" 2>&1 &
side=$!
status=0
nice -n 10 make test mutants || status=1
wait "$side" || status=1
cat "$side_log"
rm -f "$side_log"
if [ $status -eq 0 ]; then
  make coverage || status=1
fi
exit $status

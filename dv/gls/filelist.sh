#!/usr/bin/env bash
set -eu
cd "$(dirname "$0")/../.."

build=$1
netlist=$2
out=$3
cells=${CELL_MODEL_DIR:-$FLOW_HOME/platforms/asap7/verilog/stdcell}

if [ ! -f "$netlist" ]; then
  echo "gate-level: no netlist $netlist" >&2
  exit 1
fi
mkdir -p "$out"

# The testbench sets the parameters of pln_top, which the netlist no longer
# has. Unused ones are declared so that the same testbench elaborates.
sed 's/^module pln_top(/module pln_top #(parameter NumIoq = 0, NumIoCtx = 0, NumAdmCtx = 0, NumVec = 0, NumNs = 0, CoalTick = 0) (/' \
  "$netlist" >"$out/pln_top.v"
if ! grep -q '^module pln_top #' "$out/pln_top.v"; then
  echo "gate-level: no module pln_top in $netlist" >&2
  exit 1
fi

{
  printf '%s\n' ${SIM_NETLIST_OPTS:-}
  grep '^-G' "rtl/pln_$build.f"
  echo rtl/pkg/pln_pkg.sv
  ls "$cells"/asap7sc7p5t_*_RVT_*.v
  ls rtl/macros/*.sv
  echo "$out/pln_top.v"
} >"$out/pln_$build.f"

#!/bin/bash
# A netlist in Poppy from unknown state through reset: gate_reset.sh OUT_DIR NETLIST
set -euo pipefail
out=$(realpath -m "$1")
netlist=$(realpath "$2")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?must name the flow folder of OpenROAD-flow-scripts}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

mkdir -p "$out"
{
  echo "$root/rtl/shn_pkg.sv"
  echo "$netlist"
  for model in "$cells"/*RVT*.v "$cells"/empty.v "$root"/dv/tb/gate/fake*.v; do echo "-v $model"; done
  echo "$root/dv/tb/gate/shn_gate_reset_tb.sv"
} > "$out/sources.f"

# Poppy exits 1 on $error; the pass line is required as well
cd "$out"
rc=0
poppy sim -f sources.f --top shn_gate_reset_tb -nospecify --timescale 1ns/1ps --seed 1 > sim.log 2>&1 || rc=$?
tail -n 15 sim.log
if [[ $rc != 0 ]] || ! grep -q '^PASS: every control output known' sim.log; then
  echo "netlist reset check failed (exit $rc): $out/sim.log"
  exit 1
fi

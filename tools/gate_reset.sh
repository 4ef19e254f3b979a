#!/bin/bash
# A netlist in Poppy from unknown state through reset: gate_reset.sh OUT_DIR NETLIST
set -euo pipefail
out=$(realpath -m "$1")
netlist=$(realpath "$2")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?must name the flow folder of OpenROAD-flow-scripts}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

# The netlist must be of the present sources
mkdir -p "$out"
"$root/syn/check_stamp.sh" "$(dirname "$netlist")" "$root/rtl/shn_hnf.f" | tee "$out/stamp.txt"

mkdir -p "$out"
{
  echo "$root/rtl/shn_pkg.sv"
  echo "$netlist"
  for model in "$cells"/*RVT*.v "$cells"/empty.v "$root"/dv/tb/gate/fake*.v; do echo "-v $model"; done
  echo "$root/dv/tb/gate/shn_gate_reset_tb.sv"
} > "$out/sources.f"

# Every output of the netlist's top but the flit and read-data buses is a control output
awk '/^module shn_hnf_top[ (]/,/^endmodule/' "$netlist" |
  sed -nE 's/^[[:space:]]*output[[:space:]]+(\[[^]]*\][[:space:]]*)?//p' | tr ',;' '\n\n' |
  sed -E 's/[[:space:]]//g' | grep -Ev '^$|_flit_o$|^prdata_o$' | sort -u > "$out/controls.txt"
if [[ ! -s $out/controls.txt ]]; then
  echo "netlist reset check failed: no control outputs found in module shn_hnf_top of $netlist"
  exit 1
fi

# Poppy exits 1 on $error; the pass line is required as well, and the testbench must have
# checked every control output
cd "$out"
rc=0
poppy sim -f sources.f --top shn_gate_reset_tb -nospecify --timescale 1ns/1ps --seed 1 > sim.log 2>&1 || rc=$?
{ grep -v "^control output " sim.log || true; } | tail -n 15
sed -n 's/^control output //p' sim.log | sort -u > checked.txt
unchecked=$(comm -23 controls.txt checked.txt | tr '\n' ' ')
if [[ -n $unchecked ]]; then
  echo "netlist reset check failed: the testbench does not check ${unchecked% }"
  exit 1
fi
if [[ $rc != 0 ]] || ! grep -q '^PASS: every control output known' sim.log; then
  echo "netlist reset check failed (exit $rc): $out/sim.log"
  exit 1
fi
echo "netlist reset check passed: $(wc -l < checked.txt) control outputs known after reset"

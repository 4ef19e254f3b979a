#!/bin/bash
# A cocotb test module on a netlist in Poppy: gate_test.sh OUT_DIR NETLIST TEST_MODULE
set -euo pipefail
out=$(realpath -m "$1")
netlist=$(realpath "$2")
module=$3
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?must name the flow folder of OpenROAD-flow-scripts}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

# The netlist must be of the present sources
mkdir -p "$out"
"$root/syn/check_stamp.sh" "$(dirname "$netlist")" "$root/rtl/shn_hnf.f" | tee "$out/stamp.txt"

# The testbench's shell and package read the reduced sizes, as the netlist has them
mkdir -p "$out"
{
  echo "+define+SHN_SMALL_ARRAYS"
  echo "+incdir+$root/rtl"
  echo "$root/rtl/shn_pkg.sv"
  echo "$netlist"
  for model in "$cells"/*RVT*.v "$cells"/empty.v "$root"/dv/tb/gate/fake*.v; do echo "-v $model"; done
  echo "$root/dv/tb/shn_hnf_tb.sv"
} > "$out/sources.f"

export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=shn_hnf_tb
export COCOTB_RESULTS_FILE=$out/results.xml
export COCOTB_RANDOM_SEED=${SEED:-1}
export PYTHONPATH=$root/dv/tb/gate:$root/dv/tb:$root/dv:$root/dv/model
export PYGPI_PYTHON_BIN=$(cocotb-config --python-bin)
export GPI_USERS="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"
rm -f "$out/results.xml"

# A failed cocotb test still exits 0, so the results file decides, and a run of no tests fails
cd "$out"
rc=0
poppy sim -f sources.f --top shn_hnf_tb -nospecify --timescale 1ns/1ps --seed "$COCOTB_RANDOM_SEED" \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)" > sim.log 2>&1 || rc=$?
tail -n 15 sim.log
python3 - "$out/results.xml" "$rc" <<'CHECK'
import sys
import xml.etree.ElementTree as tree

path, rc = sys.argv[1], int(sys.argv[2])
try:
    cases = tree.parse(path).getroot().iter("testcase")
    cases = list(cases)
except (OSError, tree.ParseError) as error:
    sys.exit(f"netlist test failed: {error}")
failed = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]
if rc != 0 or not cases or failed:
    sys.exit(f"netlist test failed: simulator exit {rc}, {len(cases)} tests, failed {failed}")
print(f"netlist test passed: {len(cases)} tests")
CHECK

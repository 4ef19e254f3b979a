#!/bin/bash
# Synthesis with gatesyn from the layout config: synth.sh OUT_DIR full|small FILELIST
set -euo pipefail
out=$(realpath -m "$1")
size=$2
filelist=$(realpath "$3")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?must name the flow folder of OpenROAD-flow-scripts}"

# The flow's own variables for this config, as a shell script. The stamp is taken before
# synthesis reads the sources and kept only once the netlist is done.
rm -rf "$out"
mkdir -p "$out"
stamp=$("$root/syn/source_stamp.sh" "$filelist")
make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out" \
  SHN_SIZE="$size" SHN_FILELIST="$filelist" vars > "$out/vars.log"
set +u
source "$(find "$out/objects" -name vars.sh)"
set -u

# SYNTH_KEEP_PORTS=1 keeps every unit's ports, for the layout and the equivalence check by unit.
# make synth times the netlist with the borders open.
if [[ "${SYNTH_KEEP_PORTS:-0}" == 1 ]]; then
  export SYNTH_GATESYN_TCL="$root/tools/synth_ports.tcl"
else
  export SYNTH_GATESYN_TCL="$root/tools/synth.tcl"
fi
export SYNTH_GATESYN_STAGES="$out/stages"
export NUM_CORES=${NUM_CORES:-4}
mkdir -p "$RESULTS_DIR" "$REPORTS_DIR" "$LOG_DIR"

gatesyn --run-record "$REPORTS_DIR/synth.run.json" --orfs -o "$out/netlist.v" 2>&1 |
  tee "$LOG_DIR/synth.log"

# Every failing endpoint of the netlist at the slow corner, and their sums by unit
gatesyn "$root/tools/timing_units.tcl" "$out/netlist.v" > "$REPORTS_DIR/synth_endpoints.txt" 2>&1 ||
  { tail -20 "$REPORTS_DIR/synth_endpoints.txt"; exit 1; }
"$root/tools/timing_units.py" "$REPORTS_DIR/synth_endpoints.txt" > "$REPORTS_DIR/synth_units.txt"
head -40 "$REPORTS_DIR/synth_units.txt"

# Reference of the same sources and settings, for the equivalence check
gatesyn --orfs -ref "$out/ref.v" > "$LOG_DIR/ref.log" 2>&1 || { cat "$LOG_DIR/ref.log"; exit 1; }
echo "$stamp" > "$out/stamp.txt"
echo "netlist: $out/netlist.v ($(head -n 1 "$out/stamp.txt")), reference: $out/ref.v, reports: $REPORTS_DIR (synth_units.txt by unit)"

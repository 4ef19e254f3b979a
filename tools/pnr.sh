#!/bin/bash
# Layout of the whole block at reduced sizes: pnr.sh OUT_DIR FILELIST
set -euo pipefail
out=$(realpath -m "$1")
filelist=$(realpath "$2")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?must name the flow folder of OpenROAD-flow-scripts}"
cores=${NUM_CORES:-$(nproc)}
netlist=$out/synth/netlist.v
flow=$out/flow
results=$flow/results/asap7/shn_hnf/base

# Synthesis, again only where a source or a setting that it reads is newer than the netlist, or
# where the modules that it keeps have changed
keep=$(python3 "$root/syn/units.py" --keep "$root/rtl/shn_hnf_top.sv")
if [[ ! -f $netlist ]] || [[ "$(cat "$out/synth/keep.txt" 2> /dev/null)" != "$keep" ]] ||
  ! "$root/syn/check_stamp.sh" "$out/synth" "$filelist"; then
  SYNTH_KEEP_PORTS=1 NUM_CORES=$cores "$root/tools/synth.sh" "$out/synth" small "$filelist"
  echo "$keep" > "$out/synth/keep.txt"
fi

# A run on this netlist with these settings goes on from its last finished stage. make would
# otherwise redo every stage, because it takes the copied netlist as newer than the stages.
settings=("$netlist" "$out/synth/stamp.txt" "$root/syn/config.mk" "$root/syn/shn_hnf.sdc" "$root/syn/time_resets.tcl" "$root/syn/corner_modes.tcl"
  "$root/syn/final_figures.tcl" "$root/tools/pnr_options.tcl")
resume=()
if [[ -f $results/1_2_yosys.v && -z $(find "${settings[@]}" -newer "$results/1_2_yosys.v" | head -n 1) ]]; then
  resume=(-o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc")
  echo "layout goes on in $flow"
else
  rm -rf "$flow"
fi

# One run of the stock flow with laypnr, from gatesyn's netlist. The stock flow has no setting
# that keeps the units' ports or gives the ports' virtual clock the latency of the tree, so
# pnr_options.tcl does both before the floorplan. Without the second, every input missed hold by
# about the tree's delay (1 ns), and the hold repair after the tree took 19,830 endpoints.
# PNR_ALIGN_VIRTUAL_CLOCKS=1 on the make command line did not reach laypnr (LPN-0034 in the
# clock tree step), so the hook calls the commands.
mkdir -p "$flow"
rc=0
timeout -k 60 "${PNR_TIMEOUT:-21600}" \
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$flow" \
    SHN_SIZE=small SHN_FILELIST="$filelist" PRE_FLOORPLAN_TCL="$root/tools/pnr_options.tcl" \
    OPENROAD_EXE="$(command -v laypnr)" SYNTH_NETLIST_FILES="$netlist" NUM_CORES="$cores" \
    "${resume[@]}" finish > "$out/flow.log" 2>&1 || rc=$?
if [[ $rc != 0 ]]; then
  echo "layout stopped (exit $rc): $out/flow.log"
  tail -n 20 "$out/flow.log"
fi

status=0
{
  echo "layout of the netlist of $(head -n 1 "$out/synth/stamp.txt")"
  python3 "$root/syn/pnr_report.py" "$flow" --paths "$out/failing_paths.txt"
} | tee "$out/report.txt" || status=$?
[[ $rc == 0 ]] || exit 2
exit $status

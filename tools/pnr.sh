#!/bin/bash
# Layout at reduced sizes: gatesyn netlist, then the stock flow on laypnr: pnr.sh OUT_DIR FILELIST [TARGET]
set -euo pipefail
out=$(realpath -m "$1")
filelist=$(realpath "$2")
target=${3:-finish}
root=$(cd "$(dirname "$0")/.." && pwd)

"$root/tools/synth.sh" "$out/synth" small "$filelist"

make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out/flow" \
  SHN_SIZE=small SHN_FILELIST="$filelist" OPENROAD_EXE="$(command -v laypnr)" SYNTH_NETLIST_FILES="$out/synth/netlist.v" \
  NUM_CORES="$(nproc)" "$target" 2>&1 | tee "$out/flow.log"

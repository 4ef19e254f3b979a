#!/bin/bash
# Layout at reduced sizes, unit by unit: pnr.sh OUT_DIR FILELIST [UNIT..]
set -euo pipefail
out=$(realpath -m "$1")
filelist=$(realpath "$2")
shift 2
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?must name the flow folder of OpenROAD-flow-scripts}"
cores=${NUM_CORES:-4}
netlist=$out/synth/netlist.v

# Synthesis, again only where a source or a setting that it reads is newer than the netlist, or
# where the modules that it keeps have changed
sources=("$root/rtl" "$filelist" "$root/syn/config.mk" "$root/tools/synth.sh" "$root/tools/synth_ports.tcl")
keep=$(python3 "$root/syn/units.py" --keep "$root/rtl/shn_hnf_top.sv")
if [[ ! -f $netlist ]] || [[ "$(cat "$out/synth/keep.txt" 2> /dev/null)" != "$keep" ]] ||
  [[ -n $(find "${sources[@]}" -newer "$netlist" -type f | head -n 1) ]]; then
  SYNTH_KEEP_PORTS=1 NUM_CORES=$cores "$root/tools/synth.sh" "$out/synth" small "$filelist"
  echo "$keep" > "$out/synth/keep.txt"
fi

# Port budgets of the units, from a timing of this netlist as a whole. PNR_BUDGETS=1 writes the
# table again; otherwise a table made from another netlist stops the run.
budgets=$root/syn/unit_budgets.txt
if [[ "${PNR_BUDGETS:-0}" == 1 ]]; then
  (set +u; source "$(find "$out/synth/objects" -name vars.sh)"; set -u
   "$root/tools/unit_budgets.py" "$netlist" "$out/budgets" "$budgets")
else
  "$root/tools/unit_budgets.py" "$netlist" "$out/budgets" "$budgets" --check
fi

# Every unit below the top, or those named
mkdir -p "$out/units"
python3 "$root/syn/units.py" "$netlist" --list > "$out/units/all.txt"
if [[ $# -gt 0 ]]; then
  units=()
  for path in "$@"; do
    module=$(python3 "$root/syn/units.py" "$netlist" --module "$path")
    cells=$(awk -v module="$module" '$2 == module { print $3; exit }' "$out/units/all.txt")
    units+=("$path $module ${cells:--} $(echo "$path" | sed -e 's/[^A-Za-z0-9]\+/_/g' -e 's/^_//' -e 's/_$//')")
  done
else
  mapfile -t units < "$out/units/all.txt"
fi

# One layout at a time; a failed unit does not stop the others
failed=0
variants=()
for line in "${units[@]}"; do
  read -r path module cells variant <<< "$line"
  echo "=== $path ($module, $cells cells) $(date -u +%H:%M:%S)"
  python3 "$root/syn/units.py" "$netlist" --extract "$path" "$out/units/$variant.v" \
    --budgets "$budgets" "$out/units/$variant.budgets.txt" > /dev/null
  for folder in objects logs reports results; do
    rm -rf "$out/flow/$folder/asap7/shn_hnf/$variant"
  done
  rc=0
  timeout -k 60 "${PNR_UNIT_TIMEOUT:-5400}" \
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out/flow" \
      SHN_SIZE=small SHN_FILELIST="$filelist" SHN_UNIT="$path" SHN_UNIT_MODULE="$module" \
      SHN_BUDGETS="$out/units/$variant.budgets.txt" \
      OPENROAD_EXE="$(command -v laypnr)" SYNTH_NETLIST_FILES="$out/units/$variant.v" \
      NUM_CORES="$cores" finish > "$out/$variant.log" 2>&1 || rc=$?
  if [[ $rc != 0 ]]; then
    echo "layout of $path stopped (exit $rc): $out/$variant.log"
    tail -n 5 "$out/$variant.log"
    failed=1
  fi
  variants+=("$variant")

  # A finished run keeps its logs, reports and final netlist and constraints; PNR_KEEP=all keeps
  # the stage databases as well, which took about 23 GB over every unit
  if [[ "${PNR_KEEP:-final}" != all ]]; then
    rm -rf "$out/flow/objects/asap7/shn_hnf/$variant"
    find "$out/flow/results/asap7/shn_hnf/$variant" -type f ! -name '6_final.v' ! -name '6_final.sdc' \
      ! -name '6_final.odb' ! -name '6_final.gds' -delete 2> /dev/null || true
  fi
done

python3 "$root/syn/pnr_report.py" "$out/flow" "${variants[@]}" | tee "$out/report.txt" || failed=1
exit $failed

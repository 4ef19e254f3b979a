#!/bin/bash
# eqcheck of netlists against the RTL reference of their synthesis run
#   eq.sh OUT_DIR SYNTH_DIR                 the synthesized netlist, whole, then unit by unit
#   eq.sh OUT_DIR SYNTH_DIR PNR_DIR         each routed unit of make pnr
# EQ_ONLY names the units to check, for a second try of some; the whole netlist is then left out.
set -euo pipefail
out=$(realpath -m "$1")
synth=$(realpath "$2")
pnr=${3:+$(realpath -m "$3")}
named=" ${EQ_ONLY:-} "
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?must name the flow folder of OpenROAD-flow-scripts}"
threads=${EQ_THREADS:-4}

for file in "$synth/netlist.v" "$synth/ref.v"; do
  [[ -f $file ]] || { echo "equivalence check failed: $file does not exist"; exit 1; }
done
set +u
source "$(find "$synth/objects" -name vars.sh)"
set -u
libs=$(for lib in $WC_LIB_FILES; do printf "'%s', " "$lib"; done)
rm -rf "$out"
mkdir -p "$out"

# Reference of the same sources and settings with the named units as black boxes
reference() {
  local dir=$1 boxes=$2
  [[ -f $dir/ref.v ]] && return 0
  mkdir -p "$dir"
  if [[ -z $boxes ]]; then
    cp "$synth"/ref.v* "$dir/"
  else
    SYNTH_BLACKBOXES="$boxes" gatesyn --orfs -ref "$dir/ref.v" > "$dir/ref.log" 2>&1 ||
      { tail -n 20 "$dir/ref.log"; return 1; }
  fi
}

# One check in a folder of its own. eqcheck refuses inputs in its working folder and paths
# through links, so they are copied one folder below a real one.
check() {
  local name=$1 refdir=$2 netlist=$3 budget=$4
  local dir=$out/$name
  mkdir -p "$dir/in"
  cp "$refdir/ref.v" "$refdir/ref.v.boxes" "$dir/in/"
  cp "$netlist" "$dir/in/net.v"
  local hints=
  if [[ -d $synth/stages ]]; then
    cp -r "$synth/stages" "$dir/in/stages"
    hints="hints: ['in/stages']"
  fi

  # Where the reference holds x (a case without a default), synthesis may pick any value
  # there, so those x are don't-cares. Every unit runs on a clock of its own gate, so the
  # checker sees crossings between them, and with registers free it cannot pair those that
  # drive them: control_rule is off, so pulses on clocks and clears go unchecked.
  local golden_x=free
  if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$refdir/ref.v.found"; then
    golden_x=dont_care
  fi

  cat > "$dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$DESIGN_NAME'
verilog_design2_top: '$DESIGN_NAME'
liberty_files: [${libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
control_rule: off
$hints
threads: $threads
budget_wall_s: $budget
report_json: report.json
log_file: eq.log
JOB

  local rc=0
  (cd "$dir" && eqcheck --config job.yaml > eq.out 2>&1) || rc=$?
  local verdict
  case $rc in
    0) verdict="proved" ;;
    1) verdict="FAILED, the designs differ" ;;
    2) verdict="FAILED, no answer within ${budget} s" ;;
    *) verdict="FAILED, exit $rc" ;;
  esac
  printf '%-28s %-8s %s (%s)\n' "$name" "x:$golden_x" "$verdict" "$(grep -m1 'Verdict' "$dir/eq.out" || tail -n 1 "$dir/eq.out")" | tee -a "$out/summary.txt"
  return $rc
}

groups=$out/groups.txt
python3 "$root/syn/units.py" "$synth/netlist.v" --eq-groups > "$groups"
failed=0

if [[ -z $pnr ]]; then
  # The whole netlist, and where that gets no answer, each unit with the others boxed
  rc=2
  if [[ $named == "  " ]]; then
    rc=0
    check whole "$synth" "$synth/netlist.v" "${EQ_BUDGET_S:-1800}" || rc=$?
  fi
  if [[ $rc == 2 ]]; then
    while read -r -u 3 name module cells boxed; do
      if [[ $named != "  " && $named != *" $name "* ]]; then
        continue
      fi
      boxes=$(python3 "$root/syn/units.py" "$synth/netlist.v" --boxes "$name")
      reference "$out/refs/$name" "$boxes" || { echo "$name: no reference"; failed=1; continue; }
      python3 "$root/syn/units.py" "$synth/netlist.v" --candidate "$name" --out "$out/refs/$name/net.v"
      check "$name" "$out/refs/$name" "$out/refs/$name/net.v" "${EQ_UNIT_BUDGET_S:-900}" || failed=1
    done 3< "$groups"
  elif [[ $rc != 0 ]]; then
    failed=1
  fi
else
  # Each routed unit in place of its synthesized module, in the check of its unit
  list=$pnr/units/all.txt
  [[ -f $list ]] || { echo "equivalence check failed: $list does not exist (make pnr)"; exit 1; }

  # Units named by EQ_ONLY may lie deeper than those of make pnr, such as one tracker entry
  if [[ $named != "  " ]]; then
    for path in $named; do
      line=$(awk -v path="$path" '$1 == path' "$list")
      if [[ -z $line ]]; then
        module=$(python3 "$root/syn/units.py" "$synth/netlist.v" --module "$path")
        line="$path $module - $(echo "$path" | sed -e 's/[^A-Za-z0-9]\+/_/g' -e 's/^_//' -e 's/_$//')"
      fi
      echo "$line"
    done > "$out/units.txt"
    list=$out/units.txt
  fi
  while read -r -u 3 path module cells variant; do
    routed=$pnr/flow/results/asap7/shn_hnf/$variant/6_final.v
    if [[ ! -f $routed ]]; then
      echo "$variant: FAILED, $routed does not exist (make pnr UNIT=$path)" | tee -a "$out/summary.txt"
      failed=1
      continue
    fi
    name=$(awk -v unit="${path%%/*}" '$1 == unit { print $1 }' "$groups")
    name=${name:-top}
    boxes=$(python3 "$root/syn/units.py" "$synth/netlist.v" --boxes "$name")
    reference "$out/refs/$name" "$boxes" || { echo "$variant: no reference"; failed=1; continue; }
    python3 "$root/syn/units.py" "$synth/netlist.v" --candidate "$name" --replace "$routed" --out "$out/refs/$name/$variant.v"
    check "$variant" "$out/refs/$name" "$out/refs/$name/$variant.v" "${EQ_UNIT_BUDGET_S:-900}" || failed=1
  done 3< "$list"
fi
exit $failed

#!/bin/bash
# eqcheck of netlists against the RTL reference of their synthesis run
#   eq.sh OUT_DIR SYNTH_DIR                 the synthesized netlist, whole, then unit by unit
#   eq.sh OUT_DIR SYNTH_DIR PNR_DIR         the routed block of make pnr, the same way
# EQ_ONLY names the checks to run, for a second try of some: "whole" or units. A name that
# matches no check fails.
# EQ_BUDGETS gives some checks a budget of their own, such as "u_snoop=3600".
set -euo pipefail
out=$(realpath -m "$1")
synth=$(realpath -m "$2")
pnr=${3:+$(realpath -m "$3")}
named=" ${EQ_ONLY:-} "
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?must name the flow folder of OpenROAD-flow-scripts}"
threads=${EQ_THREADS:-4}

# A netlist or reference that should be checked and is missing fails
rm -rf "$out"
mkdir -p "$out"
missing() {
  echo "equivalence check FAILED: $1" | tee -a "$out/summary.txt"
  exit 1
}
for file in "$synth/netlist.v" "$synth/ref.v" "$synth/ref.v.boxes" "$synth/ref.v.found"; do
  [[ -f $file ]] || missing "$file does not exist"
done
"$root/syn/check_stamp.sh" "$synth" "${EQ_FILELIST:-$root/rtl/shn_hnf.f}" | tee -a "$out/summary.txt" ||
  missing "the netlist of $synth is not of the present sources"
vars=$(find "$synth/objects" -name vars.sh 2> /dev/null)
[[ $(wc -l <<< "$vars") == 1 && -f $vars ]] || missing "no single vars.sh below $synth/objects"
set +u
source "$vars"
set -u
libs=$(for lib in $WC_LIB_FILES; do printf "'%s', " "$lib"; done)

budget_of() {
  local name=$1 budget=$2 entry
  for entry in ${EQ_BUDGETS:-}; do
    [[ ${entry%%=*} == "$name" ]] && budget=${entry#*=}
  done
  echo "$budget"
}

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

  local rc=0 start=$SECONDS
  (cd "$dir" && eqcheck --config job.yaml > eq.out 2>&1) || rc=$?
  local verdict
  case $rc in
    0) verdict="proved" ;;
    1) verdict="FAILED, the designs differ" ;;
    2) verdict="FAILED, no answer within ${budget} s" ;;
    *) verdict="FAILED, exit $rc" ;;
  esac
  printf '%-28s %-8s %s in %d s on %d thread%s (%s)\n' "$name" "x:$golden_x" "$verdict" "$((SECONDS - start))" \
    "$threads" "$([[ $threads == 1 ]] || echo s)" "$(grep -m1 -o 'Verdict.*' "$dir/eq.out" || tail -n 1 "$dir/eq.out")" | tee -a "$out/summary.txt"
  return $rc
}

# Each unit with the other units boxed, and the top with all of them boxed
unit_checks() {
  local netlist=$1 groups=$2 name module cells boxed boxes
  while read -r -u 3 name module cells boxed; do
    if [[ $named != "  " && $named != *" $name "* ]]; then
      continue
    fi
    boxes=$(python3 "$root/syn/eq_units.py" "$netlist" --boxes "$name")
    reference "$out/refs/$name" "$boxes" || { echo "$name: FAILED, no reference" | tee -a "$out/summary.txt"; failed=1; continue; }
    python3 "$root/syn/eq_units.py" "$netlist" --candidate "$name" --out "$out/refs/$name/net.v"
    check "$name" "$out/refs/$name" "$out/refs/$name/net.v" "$(budget_of "$name" "${EQ_UNIT_BUDGET_S:-900}")" || failed=1
  done 3< "$groups"
}

groups=$out/groups.txt
python3 "$root/syn/eq_units.py" "$synth/netlist.v" --groups > "$groups"
[[ -s $groups ]] || missing "no unit checks listed for $synth/netlist.v"
failed=0

# The whole netlist, and where that gets no answer, each unit. The whole's missing answer stays
# a failure when every unit is proved.
whole_then_units() {
  local netlist=$1 groups=$2 rc=2
  if [[ $named == "  " || $named == *" whole "* ]]; then
    rc=0
    check whole "$synth" "$netlist" "$(budget_of whole "${EQ_BUDGET_S:-1800}")" || rc=$?
    [[ $rc == 0 ]] || failed=1
  fi
  if [[ ($named == "  " && $rc == 2) || -n $(echo ${named// whole / }) ]]; then
    unit_checks "$netlist" "$groups"
  fi
}

if [[ -z $pnr ]]; then
  whole_then_units "$synth/netlist.v" "$groups"
else
  # The routed block keeps the units of its synthesized netlist, so where it gets no answer whole
  # it is proved unit by unit against the reference of that synthesis run
  routed=$pnr/flow/results/asap7/shn_hnf/base/6_final.v
  [[ -f $routed ]] || missing "$routed does not exist (make pnr)"
  python3 "$root/syn/eq_units.py" "$routed" --groups > "$out/routed_groups.txt"
  units_of() { cut -d' ' -f1,2,4- "$1" | sed -E 's/^([^ ]+ [^ ]+)__[0-9a-f]{8} /\1 /'; }
  if ! diff <(units_of "$groups") <(units_of "$out/routed_groups.txt") > "$out/groups.diff"; then
    missing "the routed netlist has other units than $synth/netlist.v ($out/groups.diff)"
  fi
  whole_then_units "$routed" "$out/routed_groups.txt"
fi

# Every check that EQ_ONLY names must have run
for name in $named; do
  if ! awk -v name="$name" '$1 == name || $1 == name ":" { found = 1 } END { exit !found }' "$out/summary.txt"; then
    echo "$name: FAILED, EQ_ONLY names it but no such check ran" | tee -a "$out/summary.txt"
    failed=1
  fi
done

proved=$(grep -c ' proved in ' "$out/summary.txt" || true)
total=$(grep -cv -e '^netlist of ' "$out/summary.txt" || true)
echo "equivalence: $proved of $total checks proved, $([[ $failed == 0 ]] && echo passed || echo FAILED)" |
  tee -a "$out/summary.txt"
exit $failed

#!/bin/bash
# eqcheck of a netlist against the RTL reference of its synthesis run: eq.sh OUT_DIR SYNTH_DIR [NETLIST]
set -euo pipefail
out=$(realpath -m "$1")
synth=$(realpath "$2")
netlist=$(realpath "${3:-$synth/netlist.v}")
: "${FLOW_HOME:?must name the flow folder of OpenROAD-flow-scripts}"

# eqcheck refuses inputs in its working folder and paths through links, so they are
# copied one folder below a real one
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")
cp "$synth/ref.v" "$synth/ref.v.boxes" "$out/in/"
cp "$netlist" "$out/in/net.v"
hints=
if [[ -d $synth/stages ]]; then
  cp -r "$synth/stages" "$out/in/stages"
  hints="hints: ['in/stages']"
fi

# Libraries of the synthesis run: standard cells of the slow corner, then the macros
set +u
source "$(find "$synth/objects" -name vars.sh)"
set -u
libs=$(for lib in $WC_LIB_FILES; do printf "'%s', " "$lib"; done)

# Where the reference holds x (a case without a default), synthesis may pick any value there,
# so those x are don't-cares; the run says so
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$synth/ref.v.found"; then
  golden_x=dont_care
  echo "reference has x or undriven nets (findings below), checked with golden_x: dont_care"
  grep -E '^(x|undriven|full_case|parallel_case) ' "$synth/ref.v.found" | head -n 20
fi

cat > "$out/job.yaml" <<JOB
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
$hints
threads: $(nproc)
budget_wall_s: ${EQ_BUDGET_S:-3600}
report_json: report.json
log_file: eq.log
JOB

cd "$out"
rc=0
eqcheck --config job.yaml > eq.out 2>&1 || rc=$?
tail -n 20 eq.out
case $rc in
  0) echo "equivalence check passed: $netlist" ;;
  1) echo "equivalence check failed, the designs differ: $out/eq.log" ;;
  2) echo "equivalence check failed, no answer within the budget: $out/eq.log" ;;
  *) echo "equivalence check failed, exit $rc: $out/eq.out" ;;
esac
exit $rc

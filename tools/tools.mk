# Team tools, included by the Makefile: Poppy simulates, gatesyn elaborates and synthesizes,
# laypnr places and routes

# cocotb on Poppy; an empty command runs Verilator instead
DEFAULT_SIM_COMMAND := tools/cocotb_poppy.sh

# A SystemVerilog testbench on Poppy, from a file list and a top; it exits 1 on $$error or a
# failed assertion
sv_sim_run = poppy sim -F $(1) --top $(2) --seed $(SEED)

# Elaboration: latches, loops, undriven and multiply driven nets are refused, and any warning fails
ELAB_COMMAND = gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox $(CLOCK_GATE)
ELAB_FINDINGS := ^(Warning|ERROR)

# SV-258 is waived. With the clock gate black-boxed, its output clock counts as made from the
# registers behind its enable, so each gated register is reported as racing them. The gate's
# latch holds the enable while the clock is high, so there is no race; the same design read with
# the gate's own body gives no SV-258.
ELAB_WAIVED := SV-258

synth_run = tools/synth.sh $(1) full $(FILELIST)
pnr_run = tools/pnr.sh $(1) $(FILELIST)

# Equivalence with eqcheck: the synthesized netlist against its reference, then the routed
# netlist of the layout against the reference of the reduced build, where the layout has run
routed_netlist = $(1)/flow/results/asap7/shn_hnf/base/6_final.v
eq_run = tools/eq.sh $(1)/synth $(2) && \
  if [[ -f $(call routed_netlist,$(3)) ]]; then tools/eq.sh $(1)/routed $(3)/synth $(call routed_netlist,$(3)); \
  else echo "routed netlist: not checked, $(call routed_netlist,$(3)) does not exist (make pnr)"; fi

# Team tools, included by the Makefile: Poppy simulates, gatesyn elaborates and synthesizes,
# laypnr places and routes

# cocotb on Poppy; an empty command runs Verilator instead
DEFAULT_SIM_COMMAND := tools/cocotb_poppy.sh

# A SystemVerilog testbench on Poppy, from a file list and a top, on one thread and one evaluation
# path as in cocotb_poppy.sh; it exits 1 on $$error or a failed assertion
sv_sim_run = poppy sim --threads 1 --repeat -F $(1) --top $(2) --seed $(SEED)

# Elaboration: latches, loops, undriven and multiply driven nets are refused, and any warning fails
ELAB_COMMAND = gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox $(CLOCK_GATE)
ELAB_FINDINGS := ^(Warning|ERROR)

# SV-258 is waived. With the clock gate black-boxed, its output clock counts as made from the
# registers behind its enable, so each gated register is reported as racing them. The gate's
# latch holds the enable while the clock is high, so there is no race; the same design read with
# the gate's own body gives no SV-258.
ELAB_WAIVED := SV-258

synth_run = tools/synth.sh $(1) full $(FILELIST)
synth_small_run = SYNTH_KEEP_PORTS=1 tools/synth.sh $(1) small $(FILELIST)
synth_ports_run = SYNTH_KEEP_PORTS=1 tools/synth.sh $(1) full $(FILELIST)
pnr_run = tools/pnr.sh $(1) $(FILELIST)

# Netlist simulation in Poppy with the cell models and our macro models
gate_test_run = tools/gate_test.sh $(1) $(2) $(3)
gate_reset_run = tools/gate_reset.sh $(1) $(2)

# Equivalence with eqcheck: the synthesized netlist, whole and then unit by unit where the whole
# gets no answer, and the routed block unit by unit; a netlist that is missing fails
eq_run = status=0; \
  $(if $(filter synth,$(EQ_STEPS)),tools/eq.sh $(1)/synth $(2) || status=1;) \
  $(if $(filter routed,$(EQ_STEPS)),tools/eq.sh $(1)/routed $(4) $(3) || status=1;) \
  exit $$status

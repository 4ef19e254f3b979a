# Team tools, included by the Makefile: Poppy simulates, gatesyn elaborates and synthesizes,
# laypnr places and routes

# cocotb on Poppy; an empty command runs Verilator instead
DEFAULT_SIM_COMMAND := tools/cocotb_poppy.sh

# Elaboration: latches, loops, undriven and multiply driven nets are refused, and any warning fails
ELAB_COMMAND = gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox $(CLOCK_GATE)
ELAB_FINDINGS := ^(Warning|ERROR)

synth_run = tools/synth.sh $(1) full $(FILELIST)
pnr_run = tools/pnr.sh $(1) $(FILELIST)

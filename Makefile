# Serchio-HNF build, lint, test and implementation targets
# CI runs: make lint test elab

SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := help
.SECONDEXPANSION:

BUILD_DIR ?= build
FILELIST ?= rtl/shn_hnf.f
TOP ?= shn_hnf_top
SMALL_DEFINE := SHN_SMALL_ARRAYS
CLOCK_GATE ?= shn_clk_gate
PYTHON ?= python3

UNIT_DIR ?= dv/unit
TB_DIR ?= dv/tb
KNOWN_ISSUES ?= dv/known_issues.txt
SEED ?= 1
TEST_TIMEOUT ?= 900
BUILD_TIMEOUT ?= 2700
JOBS ?= $(shell nproc)
COVERAGE_TARGET ?= 90

include tools/tools.mk

# Each shipped build: full size, and the reduced arrays of the layout run
BUILDS := full small

.PHONY: help lint test coverage elab model formal mutants synth synth-ports pnr eq gate-test gate-reset clean check-filelist FORCE

help:
	@echo "CI:      make lint test elab formal coverage mutants"
	@echo "Others:  make model synth synth-ports pnr eq gate-test gate-reset (pnr takes UNIT=<instance path>)"
	@echo "Tools and which one runs each step: tools/README.rst"

check-filelist:
	@test -f $(FILELIST) || { echo "error: $(FILELIST) does not exist, so there is no design to read"; exit 1; }

# Lint
lint: check-filelist
	@for build in $(BUILDS); do \
	  defines=$$([[ $$build == small ]] && echo +define+$(SMALL_DEFINE) || true); \
	  echo "lint ($$build): verilator"; \
	  verilator --lint-only --quiet -Wall --top-module $(TOP) $$defines rtl/lint/verilator.vlt -f $(FILELIST); \
	  echo "lint ($$build): slang"; \
	  slang --quiet -Werror --top $(TOP) $$defines -f rtl/lint/slang.f -f $(FILELIST); \
	done

# Elaboration in synthesis, refusing latches, loops, undriven and multiply driven nets
elab: check-filelist
	@mkdir -p $(BUILD_DIR)/elab
	@for build in $(BUILDS); do \
	  defines=$$([[ $$build == small ]] && echo +define+$(SMALL_DEFINE) || true); \
	  log=$(BUILD_DIR)/elab/$$build.log; \
	  echo "elab ($$build)"; \
	  rc=0; $(ELAB_COMMAND) $$defines -f $(FILELIST) > $$log 2>&1 || rc=$$?; \
	  cat $$log; \
	  if [[ $$rc != 0 ]] || grep -E '$(ELAB_FINDINGS)' $$log | grep -Evq '$(or $(ELAB_WAIVED),^$$)'; then \
	    echo "elab ($$build) failed: $$log"; exit 1; fi; \
	done

# Tests: every dv/unit/<unit>/test_*.py and dv/tb/test_*.py (or those in TESTS), one simulator run a module
unit_tests := $(sort $(wildcard $(UNIT_DIR)/*/test_*.py))
tb_tests := $(sort $(wildcard $(TB_DIR)/test_*.py))
tests := $(strip $(or $(TESTS),$(unit_tests) $(tb_tests)))

# Under coverage the top level's build is the longest step, so its suite starts first
run_order = $(if $(filter coverage,$(1)),$(filter $(TB_DIR)/%,$(tests)) $(filter-out $(TB_DIR)/%,$(tests)),$(tests))
test_runs = $(foreach test,$(call run_order,$(1)),$(BUILD_DIR)/$(1)/$(test:.py=)/rc)
check_runs = $(PYTHON) dv/run/check.py --out $(BUILD_DIR)/$(1) --known $(KNOWN_ISSUES) \
  --timeout $(TEST_TIMEOUT) $(tests) | tee $(BUILD_DIR)/$(1)/summary.txt

# Runs go in parallel, JOBS at a time, also when make itself runs one job.
# coverage runs the same tests in Verilator, for line and branch coverage.
test coverage:
	@mkdir -p $(BUILD_DIR)/$@
	@$(if $(tests),$(MAKE) --no-print-directory -j$(JOBS) $(call test_runs,$@))
	@status=0; $(call check_runs,$@) || status=$$?; \
	  $(if $(filter coverage,$@),$(PYTHON) dv/run/coverage.py --out $(BUILD_DIR)/coverage --target $(COVERAGE_TARGET) $(tests) \
	    | tee $(BUILD_DIR)/coverage/report.txt || status=1;) \
	  exit $$status

# A path below BUILD_DIR starts with the mode (test or coverage) and goes on with the suite or module.
# Each run records its exit code, so that the checker sees every module, also after a failed build.
run_mode = $(firstword $(subst /, ,$(1)))
run_path = $(patsubst $(call run_mode,$(1))/%,%,$(1))
run_env = SEED=$(SEED) TB_TOPLEVEL=$(TB_TOPLEVEL) \
  SIM_COMMAND='$(if $(filter test,$(call run_mode,$(1))),$(DEFAULT_SIM_COMMAND))' \
  LINE_COVERAGE=$(if $(filter coverage,$(call run_mode,$(1))),1,0) \
  BUILD_JOBS=$(if $(filter $(TB_DIR)%,$(call run_path,$(1))),$(JOBS),2)

$(BUILD_DIR)/%/build.rc: FORCE
	@mkdir -p $(@D)
	@echo "build $(call run_path,$*)"
	@rc=0; $(call run_env,$*) timeout -k 30 $(BUILD_TIMEOUT) \
	  $(PYTHON) dv/run/run.py build $(call run_path,$*) $(@D) > $(@D)/build.log 2>&1 || rc=$$?; \
	  echo $$rc > $@

$(BUILD_DIR)/%/rc: $$(dir $$(@D))build.rc
	@echo "run $(call run_path,$*)"
	@mkdir -p $(@D)
	@rc=0; if [[ $$(cat $<) != 0 ]]; then echo "build failed: $(<D)/build.log" > $(@D)/log; rm -f $(@D)/coverage.dat; rc=3; else \
	  $(call run_env,$*) timeout -k 30 $(TEST_TIMEOUT) \
	  $(PYTHON) dv/run/run.py test $(call run_path,$*).py $(@D) > $(@D)/log 2>&1 || rc=$$?; fi; \
	  echo $$rc > $@

FORCE:

# Protocol models, outside CI
MODEL_FRAGMENT := dv/murphi/model.mk
ifneq ($(wildcard $(MODEL_FRAGMENT)),)
include $(MODEL_FRAGMENT)
else
model:
	@echo "error: $(MODEL_FRAGMENT) does not exist, so no model was checked"; exit 1
endif

# Proofs; sby runs in the job's folder, which its file paths count from. Each proof's properties
# also run as concurrent assertions in the simulator, from dv/formal/<job>_sim.f and <job>_tb.
formal_jobs := $(wildcard dv/formal/*.sby)
formal_dir := $(abspath $(BUILD_DIR)/formal)
formal:
	@[[ -n "$(formal_jobs)" ]] || { echo "error: no dv/formal/*.sby, so nothing was proved"; exit 1; }
	@mkdir -p $(formal_dir)
	@failed=0; for job in $(formal_jobs); do \
	  name=$$(basename $$job .sby); \
	  if (cd $$(dirname $$job) && sby -f --prefix $(formal_dir)/$$name $$name.sby) > $(formal_dir)/$$name.log 2>&1; \
	  then echo "PASS   $$name proof"; else echo "FAIL   $$name proof (log: $(formal_dir)/$$name.log)"; failed=1; fi; \
	  list=dv/formal/$${name}_sim.f; \
	  if [[ ! -f $$list ]]; then echo "FAIL   $$name assertions: $$list is missing"; failed=1; continue; fi; \
	  if (cd $(formal_dir) && $(call sv_sim_run,$(CURDIR)/$$list,$${name}_tb)) > $(formal_dir)/$$name.sim.log 2>&1; \
	  then echo "PASS   $$name assertions in simulation"; \
	  else echo "FAIL   $$name assertions in simulation (log: $(formal_dir)/$$name.sim.log)"; failed=1; fi; \
	done; exit $$failed

# Planted faults, applied to copies of the design; MUTANTS may name some ids (m01,m07)
mutants:
	@$(PYTHON) dv/mutants/run.py --build $(BUILD_DIR)/mutants --timeout $(TEST_TIMEOUT) \
	  $(if $(MUTANTS),--only $(MUTANTS))

# Synthesis at full size, and the layout at reduced sizes one unit at a time (every unit below
# the top, or the one that UNIT names by its instance path, such as u_sf or u_poc/g_trk[0].u_entry)
synth: check-filelist
	$(call synth_run,$(BUILD_DIR)/synth)

pnr: check-filelist
	$(call pnr_run,$(BUILD_DIR)/pnr)

# The full-size netlist with every unit's ports kept, which the equivalence check proves unit by unit
synth-ports: check-filelist
	$(call synth_ports_run,$(BUILD_DIR)/synth_ports)

# Equivalence to the RTL of the full-size netlist of synth-ports and of every routed unit; a missing
# one fails. EQ_PNR_DIR can name the layout of another build folder, which is only read, and
# EQ_STEPS one of the two parts.
EQ_OUT_DIR ?= $(BUILD_DIR)/eq
EQ_SYNTH_DIR ?= $(BUILD_DIR)/synth_ports
EQ_PNR_DIR ?= $(BUILD_DIR)/pnr
EQ_STEPS ?= synth routed
eq:
	@[[ -n "$(strip $(EQ_STEPS))" && -z "$(filter-out synth routed,$(EQ_STEPS))" ]] || \
	  { echo "error: EQ_STEPS must name synth, routed or both, not '$(EQ_STEPS)'"; exit 1; }
	$(call eq_run,$(EQ_OUT_DIR),$(EQ_SYNTH_DIR),$(EQ_PNR_DIR))

# The reduced build's netlist in simulation, with our RAM macro models: one top-level test, and
# reset from unknown state. The netlist is the one make pnr lays out, synthesized here if missing.
gate_netlist := $(BUILD_DIR)/pnr/synth/netlist.v

$(gate_netlist):
	$(call synth_small_run,$(BUILD_DIR)/pnr/synth)

gate-test: check-filelist $(gate_netlist)
	$(call gate_test_run,$(BUILD_DIR)/gate/test,$(gate_netlist),test_gate_flows)

gate-reset: check-filelist $(gate_netlist)
	$(call gate_reset_run,$(BUILD_DIR)/gate/reset,$(gate_netlist))

clean:
	rm -rf $(BUILD_DIR)/test $(BUILD_DIR)/coverage $(BUILD_DIR)/elab $(BUILD_DIR)/formal \
	  $(BUILD_DIR)/mutants $(BUILD_DIR)/synth $(BUILD_DIR)/pnr $(BUILD_DIR)/eq $(BUILD_DIR)/gate

# Serchio-HNF build, lint, test and implementation targets
# CI runs: make lint test elab formal coverage mutants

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
# The top level at full size, and at the reduced sizes of the layout run
TB_SUITES ?= $(TB_DIR) dv/tb_small
KNOWN_ISSUES ?= dv/known_issues.txt
SEED ?= 1
TEST_TIMEOUT ?= 1800
BUILD_TIMEOUT ?= 2700
JOBS ?= $(shell nproc)
COVERAGE_TARGET ?= 90

# make test also runs these at a second simulator seed of the random initial state
SECOND_SEED ?= 2
SECOND_SEED_TESTS ?= $(TB_DIR)/test_reset.py $(TB_DIR)/test_random_mix.py dv/tb_small/test_small_mix.py

# The CI goals run as one job graph, JOBS at a time, unless make was given its own -j. Each job
# prints its output when it ends.
ci_goals := lint test elab formal coverage mutants
ifneq ($(MAKECMDGOALS),)
ifeq ($(filter-out $(ci_goals),$(MAKECMDGOALS)),)
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif
MAKEFLAGS += --output-sync=target
endif
endif

# Wall and CPU seconds of a job, for dv/run/times.py
time_job = /usr/bin/time -f '%e %U %S' -o $(1)

include tools/tools.mk

# Each shipped build: full size, and the reduced arrays of the layout run
BUILDS := full small

.PHONY: help lint lint-builds test coverage elab elab-builds model formal mutants synth synth-ports pnr eq gate-test gate-reset clean check-filelist FORCE

help:
	@echo "CI:      make lint test elab formal coverage mutants"
	@echo "Others:  make model synth synth-ports pnr eq gate-test gate-reset"
	@echo "Tools and which one runs each step: tools/README.rst"

check-filelist:
	@test -f $(FILELIST) || { echo "error: $(FILELIST) does not exist, so there is no design to read"; exit 1; }

# Lint
lint: check-filelist $$(ci_first)
	@mkdir -p $(BUILD_DIR)
	@$(call time_job,$(BUILD_DIR)/lint.time) $(MAKE) --no-print-directory lint-builds

lint-builds:
	@for build in $(BUILDS); do \
	  defines=$$([[ $$build == small ]] && echo +define+$(SMALL_DEFINE) || true); \
	  echo "lint ($$build): verilator"; \
	  verilator --lint-only --quiet -Wall --top-module $(TOP) $$defines rtl/lint/verilator.vlt -f $(FILELIST); \
	  echo "lint ($$build): slang"; \
	  slang --quiet -Werror --top $(TOP) $$defines -f rtl/lint/slang.f -f $(FILELIST); \
	done

# Elaboration in synthesis, refusing latches, loops, undriven and multiply driven nets
elab: check-filelist $$(ci_first)
	@mkdir -p $(BUILD_DIR)/elab
	@$(call time_job,$(BUILD_DIR)/elab.time) $(MAKE) --no-print-directory elab-builds

elab-builds:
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
tb_tests := $(sort $(foreach suite,$(TB_SUITES),$(wildcard $(suite)/test_*.py)))

# A quoted pattern in TESTS is expanded here. A name that matches no file is kept, so that its
# run fails instead of dropping out of the list.
given_tests := $(foreach test,$(TESTS),$(or $(sort $(wildcard $(test))),$(test)))
tests := $(strip $(or $(given_tests),$(unit_tests) $(tb_tests)))

second_seed_tests := $(filter $(SECOND_SEED_TESTS),$(tests))

# The top level's tests are the longest, so they start first
tb_patterns := $(TB_SUITES:%=%/%)
run_order = $(filter $(tb_patterns),$(1)) $(filter-out $(tb_patterns),$(1))
test_runs = $(foreach test,$(call run_order,$(2)),$(BUILD_DIR)/$(1)/$(test:.py=)/rc)
check_runs = $(PYTHON) dv/run/check.py --out $(BUILD_DIR)/$(1) --known $(KNOWN_ISSUES) \
  --timeout $(TEST_TIMEOUT) $(3) $(2) | tee $(BUILD_DIR)/$(1)/summary.txt

# test runs every module in the simulator, and the modules of SECOND_SEED_TESTS again at
# SECOND_SEED (mode reseed). coverage runs the same tests in Verilator, for line and branch
# coverage. Runs go in parallel, JOBS at a time.
test: $$(ci_first) $$(call test_runs,test,$$(tests)) $$(call test_runs,reseed,$$(second_seed_tests))
	@mkdir -p $(BUILD_DIR)/test
	@status=0; $(call check_runs,test,$(tests)) || status=$$?; \
	  $(if $(second_seed_tests),mkdir -p $(BUILD_DIR)/reseed; echo "at simulator seed $(SECOND_SEED):"; \
	    $(call check_runs,reseed,$(second_seed_tests),--tag 'seed $(SECOND_SEED)') || status=1;) \
	  exit $$status

coverage: $$(ci_first) $$(call test_runs,coverage,$$(tests))
	@mkdir -p $(BUILD_DIR)/coverage
	@status=0; $(call check_runs,coverage,$(tests)) || status=$$?; \
	  $(PYTHON) dv/run/coverage.py --out $(BUILD_DIR)/coverage --target $(COVERAGE_TARGET) $(tests) \
	    | tee $(BUILD_DIR)/coverage/report.txt || status=1; \
	  exit $$status

# A path below BUILD_DIR starts with the mode (test, reseed or coverage) and goes on with the suite or module.
# Each run records its exit code, so that the checker sees every module, also after a failed build.
run_mode = $(firstword $(subst /, ,$(1)))
run_path = $(patsubst $(call run_mode,$(1))/%,%,$(1))
run_env = SEED=$(if $(filter reseed,$(call run_mode,$(1))),$(SECOND_SEED),$(SEED)) TB_TOPLEVEL=$(TB_TOPLEVEL) \
  SIM_COMMAND='$(if $(filter test reseed,$(call run_mode,$(1))),$(DEFAULT_SIM_COMMAND))' \
  LINE_COVERAGE=$(if $(filter coverage,$(call run_mode,$(1))),1,0) \
  BUILD_JOBS=$(if $(filter $(tb_patterns) $(TB_SUITES),$(call run_path,$(1))),$(JOBS),2)

$(BUILD_DIR)/%/build.rc: FORCE
	@mkdir -p $(@D)
	@echo "build $(call run_path,$*)"
	@rc=0; $(call run_env,$*) $(call time_job,$@.time) timeout -k 30 $(BUILD_TIMEOUT) \
	  $(PYTHON) dv/run/run.py build $(call run_path,$*) $(@D) > $(@D)/build.log 2>&1 || rc=$$?; \
	  echo $$rc > $@

$(BUILD_DIR)/%/rc: $$(dir $$(@D))build.rc
	@echo "run $(call run_path,$*)"
	@mkdir -p $(@D)
	@rc=0; if [[ $$(cat $<) != 0 ]]; then echo "build failed: $(<D)/build.log" > $(@D)/log; rm -f $(@D)/coverage.dat; rc=3; else \
	  $(call run_env,$*) $(call time_job,$@.time) timeout -k 30 $(TEST_TIMEOUT) \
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

# Proofs; sby runs in the job's folder, which its file paths count from, and its tasks take job
# slots from make. Each proof's properties also run as concurrent assertions in the simulator,
# from dv/formal/<job>_sim.f and <job>_tb. Every proof and simulation records its exit code.
formal_jobs := $(wildcard dv/formal/*.sby)
formal_names := $(basename $(notdir $(formal_jobs)))
formal_dir := $(abspath $(BUILD_DIR)/formal)
formal_proofs := $(formal_names:%=$(formal_dir)/%.rc)
formal_sims := $(formal_names:%=$(formal_dir)/%.sim.rc)

# The proofs and the top level's coverage build take longest, so with formal or coverage among the
# goals they come first in every CI goal's prerequisites, and make starts them first
ci_first = $(if $(filter formal,$(MAKECMDGOALS)),$(formal_proofs)) \
  $(if $(filter coverage,$(MAKECMDGOALS)),$(TB_SUITES:%=$(BUILD_DIR)/coverage/%/build.rc))

$(formal_dir)/%.rc: FORCE
	@mkdir -p $(@D)
	@echo "prove $*"
	@rc=0; (cd dv/formal && $(call time_job,$@.time) sby -f --prefix $(formal_dir)/$* $*.sby) \
	  > $(formal_dir)/$*.log 2>&1 || rc=$$?; echo $$rc > $@

$(formal_dir)/%.sim.rc: FORCE
	@mkdir -p $(@D)
	@echo "simulate $* assertions"
	@rc=0; if [[ ! -f dv/formal/$*_sim.f ]]; then echo "dv/formal/$*_sim.f is missing" > $(formal_dir)/$*.sim.log; rc=3; \
	  else (cd $(formal_dir) && $(call time_job,$@.time) $(call sv_sim_run,$(CURDIR)/dv/formal/$*_sim.f,$*_tb)) \
	  > $(formal_dir)/$*.sim.log 2>&1 || rc=$$?; fi; echo $$rc > $@

formal: $$(ci_first) $(formal_proofs) $(formal_sims)
	@[[ -n "$(formal_jobs)" ]] || { echo "error: no dv/formal/*.sby, so nothing was proved"; exit 1; }
	@failed=0; for name in $(formal_names); do \
	  if [[ $$(cat $(formal_dir)/$$name.rc) == 0 ]]; then echo "PASS   $$name proof"; \
	  else echo "FAIL   $$name proof (log: $(formal_dir)/$$name.log)"; failed=1; fi; \
	  if [[ $$(cat $(formal_dir)/$$name.sim.rc) == 0 ]]; then echo "PASS   $$name assertions in simulation"; \
	  else echo "FAIL   $$name assertions in simulation (log: $(formal_dir)/$$name.sim.log)"; failed=1; fi; \
	done; exit $$failed

# Planted faults, applied to copies of the design; MUTANTS may name some ids (m01,m07)
mutants: $$(ci_first)
	@mkdir -p $(BUILD_DIR)
	@$(call time_job,$(BUILD_DIR)/mutants.time) $(PYTHON) dv/mutants/run.py --build $(BUILD_DIR)/mutants --timeout $(TEST_TIMEOUT) \
	  $(if $(MUTANTS),--only $(MUTANTS))

# Synthesis at full size, and the layout of the whole block at reduced sizes
synth: check-filelist
	$(call synth_run,$(BUILD_DIR)/synth)

pnr: check-filelist
	$(call pnr_run,$(BUILD_DIR)/pnr)

# The full-size netlist with every unit's ports kept, which the equivalence check proves unit by unit
synth-ports: check-filelist
	$(call synth_ports_run,$(BUILD_DIR)/synth_ports)

# Equivalence to the RTL of the full-size netlist of synth-ports and of the routed block; a missing
# one fails. EQ_PNR_DIR can name the layout of another build folder, which is only read,
# EQ_PNR_SYNTH_DIR the synthesis run that it was laid out from, and EQ_STEPS one of the two parts.
EQ_OUT_DIR ?= $(BUILD_DIR)/eq
EQ_SYNTH_DIR ?= $(BUILD_DIR)/synth_ports
EQ_PNR_DIR ?= $(BUILD_DIR)/pnr
EQ_PNR_SYNTH_DIR ?= $(EQ_PNR_DIR)/synth
EQ_STEPS ?= synth routed
eq:
	@[[ -n "$(strip $(EQ_STEPS))" && -z "$(filter-out synth routed,$(EQ_STEPS))" ]] || \
	  { echo "error: EQ_STEPS must name synth, routed or both, not '$(EQ_STEPS)'"; exit 1; }
	$(call eq_run,$(EQ_OUT_DIR),$(EQ_SYNTH_DIR),$(EQ_PNR_DIR),$(EQ_PNR_SYNTH_DIR))

# The reduced build's netlist in simulation, with our RAM macro models: one top-level test, and
# reset from unknown state. The netlist is the one make pnr lays out, synthesized here if missing.
# Each check also compares the netlist's stamp of sources with the present tree and fails on a
# stale one, because a fresh clone gives every file one time.
gate_netlist := $(BUILD_DIR)/pnr/synth/netlist.v
netlist_sources := $(FILELIST) $(wildcard rtl/*.sv rtl/*.svh tools/synth*) syn/config.mk syn/shn_hnf.sdc \
  syn/units.py syn/source_stamp.sh

$(gate_netlist): $(netlist_sources)
	$(call synth_small_run,$(BUILD_DIR)/pnr/synth)

gate-test: check-filelist $(gate_netlist)
	$(call gate_test_run,$(BUILD_DIR)/gate/test,$(gate_netlist),test_gate_flows)

gate-reset: check-filelist $(gate_netlist)
	$(call gate_reset_run,$(BUILD_DIR)/gate/reset,$(gate_netlist))

clean:
	rm -rf $(BUILD_DIR)/test $(BUILD_DIR)/coverage $(BUILD_DIR)/elab $(BUILD_DIR)/formal \
	  $(BUILD_DIR)/mutants $(BUILD_DIR)/synth $(BUILD_DIR)/pnr $(BUILD_DIR)/eq $(BUILD_DIR)/gate

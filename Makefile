# Oolite-DEMOD build
#
# Run every target from the repository root. Paths in the .f file lists count
# from the root too. Tool commands and options live in tools/tools.mk. Set
# BUILD to keep the results of several people apart (make test BUILD=build/me).

include tools/tools.mk

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)
TEST ?=
SEED ?= 1

# Shipped builds: NUM_BRANCHES FFT_LOG2_MAX
BUILD_FULL = NUM_BRANCHES=4 FFT_LOG2_MAX=13
BUILD_SMALL = NUM_BRANCHES=2 FFT_LOG2_MAX=11
# The smallest build the parameters allow, linted and elaborated beside them
BUILD_ONE = NUM_BRANCHES=1 FFT_LOG2_MAX=13

TOP = ool_top
TOP_LIST = rtl/ool_top.f
LIB_LIST = rtl/lib.f
LIB_MODULES = $(basename $(notdir $(filter %.v,$(shell cat $(LIB_LIST)))))
MACRO_MODELS = $(wildcard dv/models/fake*.v)
HAVE_TOP = $(wildcard $(TOP_LIST))

# Lint
VERILATOR ?= verilator
VERILATOR_LINT_FLAGS = --lint-only -Wall --timing --quiet -Irtl rtl/lint_waivers.vlt
SLANG ?= slang
SLANG_WAIVERS = $(shell sed -n 's|^// slang: ||p' rtl/lint_waivers.vlt)
SLANG_FLAGS = --quiet -Werror --error-limit=50 -I rtl $(SLANG_WAIVERS)

# Simulation in Verilator (make test SIM=verilator, make coverage)
VERILATOR_SIM_FLAGS = --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 -O1
VERILATOR_COVERAGE_FLAGS = --coverage-line --coverage-user
COVERAGE_EXCLUSIONS = dv/coverage_exclusions.txt
COVERAGE_GOAL = 90
# Coverage runs every unit test and the top-level tests below (make coverage TEST=... for
# others). The other top-level tests run far too slowly in Verilator for the coverage run,
# so their cover points are read from the logs of the last make test in the simulator.
COVERAGE_TOP_TESTS = apb_regs
COVERAGE_TOP_RESULTS = $(BUILD)/test/results.txt

export SIM SIM_CMD SIM_RANDOM_INIT SIM_BUILD_CHECK VERILATOR VERILATOR_SIM_FLAGS VERILATOR_COVERAGE_FLAGS

.PHONY: all lint elab test sweep-echo sweep-csi coverage coverage-run coverage-report model-test mutants mutants-draw synth synth-unit pnr pnr-summary equiv gates versions clean

all: lint test elab

lint_build = \
  echo "lint $(TOP) $(1)" && \
  $(VERILATOR) $(VERILATOR_LINT_FLAGS) --top-module $(TOP) $(foreach param,$(1),-G$(param)) \
    -f $(TOP_LIST) $(MACRO_MODELS) && \
  $(SLANG) $(SLANG_FLAGS) --top $(TOP) $(foreach param,$(1),-G $(param)) -f $(TOP_LIST) $(MACRO_MODELS)

lint:
ifneq ($(HAVE_TOP),)
	@$(call lint_build,$(BUILD_FULL))
	@$(call lint_build,$(BUILD_SMALL))
	@$(call lint_build,$(BUILD_ONE))
else
	@set -e; for module in $(LIB_MODULES); do \
	  echo "lint $$module"; \
	  $(VERILATOR) $(VERILATOR_LINT_FLAGS) --top-module $$module -f $(LIB_LIST) $(MACRO_MODELS); \
	done
	$(SLANG) $(SLANG_FLAGS) $(foreach module,$(LIB_MODULES),--top $(module)) -f $(LIB_LIST) $(MACRO_MODELS)
endif
	@echo "lint clean"

elab:
ifneq ($(HAVE_TOP),)
	$(call elab_cmd,$(TOP),$(BUILD_FULL),$(TOP_LIST))
	$(call elab_cmd,$(TOP),$(BUILD_SMALL),$(TOP_LIST))
	$(call elab_cmd,$(TOP),$(BUILD_ONE),$(TOP_LIST))
else
	@set -e; for module in $(LIB_MODULES); do \
	  echo "elab $$module"; \
	  $(call elab_cmd,$$module,,$(LIB_LIST)); \
	done
endif
	@echo "elab clean"

test:
	$(PYTHON) scripts/run_tests.py --sim $(SIM) --seed $(SEED) --jobs $(JOBS) --work $(BUILD)/test \
	  $(if $(TEST),--test $(TEST))

# Strong-echo window sweep over phases, draws and branch counts, outside CI
SWEEP_JOBS ?= 2
SWEEP_DRAWS ?= 3
SWEEP_ARGS ?=
sweep-echo:
	$(PYTHON) dv/top/sweep_echo.py --build $(BUILD) --jobs $(SWEEP_JOBS) --draws $(SWEEP_DRAWS) --sim $(SIM) $(SWEEP_ARGS)

# Mean CSI after a lock or a blanked impulse (SWEEP_ARGS="--set impulse"), outside CI
sweep-csi:
	$(PYTHON) dv/top/sweep_csi.py --build $(BUILD) --jobs $(SWEEP_JOBS) --sim $(SIM) $(SWEEP_ARGS)

# Reference model self-tests
model-test:
	$(PYTHON) model/test_model.py

comma := ,
# Known failures are left out, because only passing tests count towards coverage
coverage_unit_tests = $(shell $(PYTHON) scripts/run_tests.py --list | \
  awk 'NR == FNR {known[$$1]; next} $$3 ~ /^dv\/unit\// && !($$1 in known) {print $$1}' dv/known_failures.txt -)
coverage_tests = $(if $(TEST),$(TEST),$(subst $(eval) ,$(comma),$(strip $(coverage_unit_tests) $(COVERAGE_TOP_TESTS))))

# A failed test fails the target, known failures as in make test; the report still runs.
# Run make test first, because the top-level cover points come from its logs.
# coverage-run and coverage-report are its two halves, so that CI can run the
# first beside make test.
coverage:
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory coverage-run || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	echo "coverage took $$(( $$(date +%s) - start )) s with $(JOBS) jobs"; \
	exit $$status

coverage-run:
	rm -rf $(BUILD)/coverage
	mkdir -p $(BUILD)/coverage
	$(PYTHON) scripts/run_tests.py --sim verilator --coverage --build-cache --seed $(SEED) --jobs $(JOBS) \
	  --work $(BUILD)/coverage/test --test $(coverage_tests) | tee $(BUILD)/coverage/tests.log

coverage-report:
	$(PYTHON) scripts/coverage_report.py --tests $(BUILD)/coverage/test --results $(BUILD)/coverage/tests.log \
	  --exclusions $(COVERAGE_EXCLUSIONS) --goal $(COVERAGE_GOAL) --out $(BUILD)/coverage \
	  --top-results $(COVERAGE_TOP_RESULTS)

MUTANT_UNITS ?=
MUTANT_JOBS ?=
mutants:
	$(PYTHON) scripts/mutants.py run $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) $(if $(MUTANT_IDS),--id $(MUTANT_IDS)) $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))

mutants-draw:
	$(PYTHON) scripts/mutants.py draw --unit $(UNIT) --count $(COUNT)

# The flow scripts' folder comes from the environment (synth and pnr only)
check_flow_home = \
  if [ -z "$(FLOW_HOME)" ]; then \
    echo "FLOW_HOME is not set: point it at the flow folder of OpenROAD-flow-scripts"; exit 1; \
  fi; \
  if [ ! -d "$(FLOW_HOME)" ]; then \
    echo "FLOW_HOME is $(FLOW_HOME), which is not a folder"; exit 1; \
  fi

# Synthesis of the full build at the core clock
synth:
	@$(check_flow_home)
	mkdir -p $(BUILD)/synth
	FLOW_HOME=$(FLOW_HOME) $(call synth_cmd,$(BUILD)/synth $(BUILD_FULL)) 2>&1 | tee $(BUILD)/synth/synth.log

# Synthesis of one unit alone (make synth-unit SYNTH_UNIT=ool_tracking SYNTH_UNIT_LIST="rtl/lib.f rtl/control.f")
SYNTH_UNIT ?= ool_tracking
SYNTH_UNIT_LIST ?= rtl/lib.f rtl/control.f
# A unit without FFT_LOG2_MAX takes SYNTH_UNIT_PARAMS=NUM_BRANCHES=4
SYNTH_UNIT_PARAMS ?= $(BUILD_FULL)
synth-unit:
	mkdir -p $(BUILD)/synth-$(SYNTH_UNIT)
	FLOW_HOME=$(FLOW_HOME) $(call synth_unit_cmd,$(SYNTH_UNIT),$(SYNTH_UNIT_LIST),syn/unit.sdc,$(BUILD)/synth-$(SYNTH_UNIT) $(SYNTH_UNIT_PARAMS)) 2>&1 \
	  | tee $(BUILD)/synth-$(SYNTH_UNIT)/synth.log

# Layout of the small build through the stock flow
PNR_DIR = $(BUILD)/pnr
PNR_NETLIST = $(PNR_DIR)/synth/ool_top.v
pnr:
	@$(check_flow_home)
	mkdir -p $(PNR_DIR)/synth
	FLOW_HOME=$(FLOW_HOME) $(call synth_cmd,$(PNR_DIR)/synth $(BUILD_SMALL)) 2>&1 | tee $(PNR_DIR)/synth/synth.log
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  FLOW_HOME=$(FLOW_HOME) \
	  WORK_HOME=$(abspath $(PNR_DIR)) \
	  OPENROAD_EXE=$(PNR_EXE) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
	  NUM_CORES=$(JOBS)
	$(PYTHON) scripts/flow_summary.py $(PNR_DIR)

pnr-summary:
	$(PYTHON) scripts/flow_summary.py $(PNR_DIR)

# Equivalence of the routed small build with its RTL
PNR_FINAL = $(PNR_DIR)/results/asap7/ool_top_2b_2k/base/6_final.v
EQUIV_NETLIST ?= $(PNR_FINAL)
equiv:
	@$(check_flow_home)
	@$(call equiv_cmd,$(EQUIV_NETLIST),$(PNR_DIR)/equiv,$(PNR_DIR)/synth/stages,$(BUILD_SMALL))

# Netlist simulation of the small build's synthesis: reset from X and one top-level test
GATE_LISTS = dv/gates/tests.txt
gates:
	@$(check_flow_home)
	@test -s $(PNR_NETLIST) || { echo "no netlist $(PNR_NETLIST): run make pnr first"; exit 1; }
	GATE_NETLIST=$(abspath $(PNR_NETLIST)) SIM_CMD='$(GATE_SIM_CMD)' \
	  $(PYTHON) scripts/run_tests.py --lists $(GATE_LISTS) --seed $(SEED) --jobs $(JOBS) \
	  --work $(BUILD)/gates $(if $(TEST),--test $(TEST))

# Formal proofs: every task of every formal/*.sby, all started at once
SBY ?= sby
FORMAL_DIR = $(BUILD)/formal
FORMAL_PROOFS = $(wildcard formal/*.sby)
FORMAL_JOBS ?= $(JOBS)
# Proof tasks that are known to fail: <task> <one-line reason>
FORMAL_KNOWN = formal/known_failures.txt
.PHONY: formal
formal:
	@mkdir -p $(FORMAL_DIR)
	@for proof in $(FORMAL_PROOFS); do \
	  name=$$(basename $$proof .sby); \
	  echo "formal $$name: $$($(SBY) --dumptasks $$proof | tr '\n' ' ')"; \
	  $(SBY) -f -j $(FORMAL_JOBS) --prefix $(FORMAL_DIR)/$$name $$proof > $(FORMAL_DIR)/$$name.log 2>&1 & \
	done; wait
	@passed=0; failed=0; known=0; \
	for proof in $(FORMAL_PROOFS); do \
	  name=$$(basename $$proof .sby); \
	  for task in $$($(SBY) --dumptasks $$proof); do \
	    status=$$(cut -d' ' -f1 $(FORMAL_DIR)/$${name}_$$task/status 2>/dev/null); \
	    reason=$$(sed -n "s/^$$task //p" $(FORMAL_KNOWN)); \
	    if [ -n "$$reason" ]; then \
	      known=$$((known + 1)); \
	      if [ "$$status" = PASS ]; then echo "XPASS $$task"; else echo "XFAIL $$task ($$reason)"; fi; \
	    elif [ "$$status" = PASS ]; then \
	      echo "PASS $$task"; passed=$$((passed + 1)); \
	    else \
	      echo "FAIL $$task ($${status:-no result}, see $(FORMAL_DIR)/$${name}_$$task)"; failed=$$((failed + 1)); \
	    fi; \
	  done; \
	done; \
	echo "$$known known failures"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

versions:
	@$(TOOL_VERSIONS); $(VERILATOR) --version; $(SLANG) --version

clean:
	rm -rf $(BUILD)

# Tool commands and options
#
# The top-level Makefile includes this file and uses only the variables and
# functions below, so that a change of tool stays inside tools/.

TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# Simulator: compiles and runs in one call
SIM ?= poppy
POPPY ?= poppy
SIM_CMD = $(POPPY) sim --timescale 1ns/1ps -f {files} --top {top} --seed {seed}
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module {module}
SIM_VERSION = $(POPPY) --version

# Synthesis lint of the whole design (make elab)
GATESYN ?= gatesyn
SYNTH = $(GATESYN)
ELAB_RULES = --rules chip --no-latches
elab_cmd = $(GATESYN) lint --top $(1) $(ELAB_RULES) -I rtl \
  $(foreach model,$(MACRO_MODELS),--ours $(model)) \
  $(foreach param,$(2),-G $(param)) \
  -f $(3)

# Synthesis (make synth)
SYNTH_SCRIPT = $(TOOLS_DIR)synth.tcl
synth_cmd = $(GATESYN) $(SYNTH_SCRIPT) $(1)
# One unit: top, file list, constraints, then the words of synth_cmd
synth_unit_cmd = SYNTH_TOP=$(1) SYNTH_LIST="$(2)" SYNTH_SDC=$(3) $(GATESYN) $(SYNTH_SCRIPT) $(4)

# Place and route through the stock flow (make pnr)
PNR ?= laypnr
PNR_EXE ?= $(shell command -v $(PNR))

# Equivalence
EQCHECK ?= eqcheck

TOOL_VERSIONS = $(POPPY) --version; $(GATESYN) --version; $(PNR) -version; $(EQCHECK) --version

# Compile without running, to tell a build error from a failing test
SIM_BUILD_CHECK = $(POPPY) sim --lint-only --timescale 1ns/1ps -f {files} --top {top}

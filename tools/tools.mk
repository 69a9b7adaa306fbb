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

# Synthesis (make synth). The netlist is the same at any thread count; another
# seed draws the cells anew, which shows how far the slack moves between runs.
SYNTH_SCRIPT = $(TOOLS_DIR)synth.tcl
SYNTH_THREADS ?= 4
SYNTH_SEED ?= 0
synth_env = SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_SEED=$(SYNTH_SEED)
synth_cmd = $(synth_env) $(GATESYN) $(SYNTH_SCRIPT) $(1)
# One unit: top, file list, constraints, then the words of synth_cmd
synth_unit_cmd = $(synth_env) SYNTH_TOP=$(1) SYNTH_LIST="$(2)" SYNTH_SDC=$(3) $(GATESYN) $(SYNTH_SCRIPT) $(4)

# Place and route through the stock flow (make pnr)
PNR ?= laypnr
PNR_EXE ?= $(shell command -v $(PNR))

# Equivalence of a netlist with the RTL (make equiv)
#
# Words: netlist, work folder, synthesis stages, then the parameters. eqcheck
# refuses inputs in its own folder and paths through links, so the inputs are
# copied one folder below the real work folder. golden_x is dont_care because
# the reference findings name out-of-range reads, which give x in the RTL.
EQCHECK ?= eqcheck
EQCHECK_WALL ?= 3600
EQCHECK_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQCHECK_CELL_LIBS = $(foreach group,AO INVBUF OA SIMPLE,$(wildcard $(EQCHECK_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_211120.lib.gz $(EQCHECK_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_220122.lib.gz)) \
  $(wildcard $(EQCHECK_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)
EQCHECK_MACRO_LIBS = $(foreach macro,fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64,$(EQCHECK_LIB_DIR)/$(macro).lib)
EQCHECK_LIBS = $(EQCHECK_CELL_LIBS) $(EQCHECK_MACRO_LIBS)
EQCHECK_CLOCKS = clk adc_clk casc_rx_clk
EQCHECK_RESETS = rst_n adc_rst_n casc_rx_rst_n
EQCHECK_RESET_CYCLES ?= 16
eqcheck_empty :=
eqcheck_space := $(eqcheck_empty) $(eqcheck_empty)
comma := ,
eqcheck_list = [$(subst $(eqcheck_space),$(comma)$(eqcheck_space),$(foreach word,$(1),'$(word)'))]
equiv_cmd = \
  set -e; \
  test -s $(1) || { echo "eqcheck: no netlist $(1)"; exit 1; }; \
  test -d $(3) || { echo "eqcheck: no synthesis stages $(3)"; exit 1; }; \
  work=$$(realpath -m $(2)); rm -rf $$work; mkdir -p $$work/in; \
  cp $(1) $$work/in/net.v; cp -r $(3) $$work/in/stages; \
  echo "eqcheck: reference of $(TOP) $(4)"; \
  $(GATESYN) ref --top $(TOP) $(foreach lib,$(EQCHECK_LIBS),--lib $(lib)) -I rtl \
    $(foreach param,$(4),-G $(param)) -f $(TOP_LIST) \
    --findings $$work/in/ref.findings -o $$work/in/ref.v > $$work/ref.log 2>&1 \
    || { tail -20 $$work/ref.log; echo "eqcheck: no reference"; exit 1; }; \
  echo "eqcheck: reference findings"; cut -d' ' -f1 $$work/in/ref.findings | sort | uniq -c; \
  { echo "input_paths:"; \
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
    echo "verilog_design1_top: '$(TOP)'"; \
    echo "verilog_design2_top: '$(TOP)'"; \
    echo "liberty_files: $(call eqcheck_list,$(EQCHECK_LIBS))"; \
    echo "mode: replace"; \
    echo "reset: {$(subst @,$(eqcheck_space),$(subst $(eqcheck_space),$(comma)$(eqcheck_space),$(foreach reset,$(EQCHECK_RESETS),$(reset):@0)))}"; \
    echo "reset_cycles: $(EQCHECK_RESET_CYCLES)"; \
    echo "golden_x: dont_care"; \
    echo "coarse_cells: true"; \
    echo "clock: $(call eqcheck_list,$(EQCHECK_CLOCKS))"; \
    echo "control_rule: off"; \
    echo "hints: ['in/stages']"; \
    echo "budget_wall_s: $(EQCHECK_WALL)"; \
    echo "threads: $(JOBS)"; \
    echo "report_json: report.json"; \
    echo "log_file: eqcheck.log"; } > $$work/job.yaml; \
  echo "eqcheck: job $$work/job.yaml"; \
  cd $$work && status=0 && $(EQCHECK) --config job.yaml > run.log 2>&1 || status=$$?; \
  tail -15 $$work/run.log; \
  case $$status in \
    0) echo "eqcheck: equivalent";; \
    1) echo "eqcheck: NOT equivalent (exit 1)";; \
    2) echo "eqcheck: no answer (exit 2), which is a failure";; \
    *) echo "eqcheck: could not check (exit $$status)";; \
  esac; \
  exit $$status

TOOL_VERSIONS = $(POPPY) --version; $(GATESYN) --version; $(PNR) -version; $(EQCHECK) --version

# Netlist simulation (make gates): cell models without their timing, from X
GATE_SIM_CMD = $(POPPY) sim --timescale 1ns/1ps -nospecify -f {files} --top {top} --seed {seed}

# Compile without running, to tell a build error from a failing test
SIM_BUILD_CHECK = $(POPPY) sim --lint-only --timescale 1ns/1ps -f {files} --top {top}

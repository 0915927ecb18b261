# Itasca-ESW: entry points of the standard tools. `make help` lists the targets.
#
# Registering a test: add one line to dv/tests.list (see the comment at its top); `make test`
# builds and runs it with the others. `make test TESTS=<regex>` runs the matching tests only.

CONFIG ?= edge_switch
BUILD  ?= build
TESTS  ?=

CONFIGS   := edge_switch lab_min
TOP       := ita_switch_top
FLOW_HOME ?= /opt/orfs/flow

# Verilator 5 from /usr/local/bin (the one in /usr/bin is older).
VERILATOR ?= /usr/local/bin/verilator
SLANG     ?= slang
YOSYS     ?= yosys
SBY       ?= sby
VERIBLE_FORMAT ?= verible-verilog-format

export TMPDIR := /tmp

MACRO_DEFINE := ITA_USE_ASAP7_MACROS
MACRO_MODELS := dv/common_cells/macro_models
include syn/macros.mk

SV_FILES := $(shell find rtl dv -name '*.sv' | sort)

# Common cells linted on their own, each as "cell" or "cell:-GNAME=VALUE:...".
COMMON_DIR := rtl/common
COMMON_PKG := $(COMMON_DIR)/ita_ram_pkg.sv
COMMON_PKG_USERS := ita_ram_1p ita_ram_1r1w ita_fifo_sync ita_async_fifo
COMMON_LINT_RUNS := \
  ita_sync_2ff ita_sync_2ff:-GWIDTH=5 ita_cdc_bus ita_cdc_bus:-GWIDTH=129 ita_reset_sync \
  ita_pipe_reg ita_skid_buffer \
  ita_rr_arbiter ita_rr_arbiter:-GN=9:-GHOLD_FOR_PACKET=1 ita_rr_arbiter:-GN=1 \
  ita_rr_pick ita_rr_pick:-GN=9 ita_rr_pick:-GN=1 ita_onehot_to_idx ita_onehot_to_idx:-GN=1 \
  ita_credit_counter ita_credit_counter:-GMAX=1 ita_clock_gate \
  ita_ram_1p ita_ram_1p:-GDEPTH=8192:-GWIDTH=512:-GLATENCY=2 ita_ram_1p:-GDEPTH=300:-GWIDTH=64 \
  ita_ram_1r1w ita_ram_1r1w:-GDEPTH=16384:-GWIDTH=14 \
  ita_ram_1r1w:-GDEPTH=256:-GWIDTH=72:-GDUAL_CLOCK=1 \
  ita_ram_1r1w:-GWR_PIPE=1 ita_ram_1r1w:-GDEPTH=16384:-GWIDTH=142:-GWR_PIPE=1 \
  ita_ram_1r1w:-GDEPTH=16384:-GWIDTH=64:-GWR_PIPE=1:-GRD_BYPASS=0 \
  ita_ram_1r1w:-GDEPTH=256:-GWIDTH=72:-GDUAL_CLOCK=1:-GWR_PIPE=1 \
  ita_ram_1p:-GDEPTH=64:-GWIDTH=32 ita_ram_1r1w:-GDEPTH=4:-GWIDTH=512 \
  ita_fifo_sync ita_fifo_sync:-GDEPTH=6:-GWIDTH=3 ita_fifo_sync:-GDEPTH=600:-GWIDTH=20 \
  ita_fifo_sync:-GDEPTH=32:-GWIDTH=64 ita_fifo_sync:-GDEPTH=32:-GWIDTH=600:-GWR_REG=1 \
  ita_async_fifo ita_async_fifo:-GDEPTH=64:-GWIDTH=530:-GPACKET_MODE=1 \
  ita_async_fifo:-GDEPTH=64:-GWIDTH=530:-GPACKET_MODE=1:-GOUT_REG=0 ita_async_fifo:-GOUT_REG=0
# The same cells elaborated by Yosys (in macro mode, as synthesis sees them).
COMMON_ELAB_RUNS := $(COMMON_LINT_RUNS)


.PHONY: help lint lint-format lint-common lint-top lint-sw doc test elab elab-common elab-top \
        formal format perf sim synth pnr gate coverage mutants clean

help:
	@echo "make lint      Verible format check of every rtl/ and dv/ .sv file; Verilator -Wall and"
	@echo "               slang on the common cells and on the top level in every configuration"
	@echo "               ($(CONFIGS)), behavioural and with the ASAP7 macro models; the"
	@echo "               software driver build, the generated register files (sw/) and make doc"
	@echo "make doc       the documents of doc/ as HTML in $(BUILD)/doc (Sphinx, every warning"
	@echo "               an error); part of make lint"
	@echo "make test      build and run every test of dv/tests.list in parallel (TESTS=<regex>,"
	@echo "               JOBS=<n>, CONFIG=<c>: top-level tests in configuration c only);"
	@echo "               see the comment at the top of dv/tests.list"
	@echo "make elab      Yosys reads the design: no latch, loop, undriven or multi-driven net"
	@echo "make formal    SymbiYosys proofs: every task of dv/formal/*.sby"
	@echo "make format    rewrite FILES (default: every rtl/ and dv/ .sv file) with Verible"
	@echo "make perf      performance tests ($(PERF_SCRIPT))"
	@echo "make sim       main simulation ($(SIM_SCRIPT)); PCAP=<file> [PORT=<n>] [OUT=<dir>]"
	@echo "               or SCENARIO=<file.json> (set-up through the driver, see the"
	@echo "               integration chapter); CONFIG=lab_min runs Lab-min"
	@echo "               WAVES=1 [WAVE_FROM=<cycle>] [WAVE_CYCLES=<n>] writes an FST waveform"
	@echo "               (also on make test TESTS=<one top-level test> [CONFIG=<c>])"
	@echo "make clean     remove $(BUILD)/"
	@echo "make synth     synthesis and slow-corner timing of CONFIG with the OpenROAD flow;"
	@echo "               UNIT=<module> times one unit alone"
	@echo "make coverage  the suite with RTL line and branch coverage against 90 %"
	@echo "make mutants   the deliberate test bugs of dv/mutants/mutants.tsv, each on a copy"
	@echo "make pnr       OpenROAD flow to a routed layout of lab_min (CONFIG=...), UNIT=<module>"
	@echo "               for one unit alone; routed nets, DRC, WC and BC setup and hold slack"
	@echo "make gate      the lab_min netlist of make synth (CONFIG=...) in Icarus: out of reset"
	@echo "               from X every control output known, then the top-level test through"
	@echo "               the ports (frames, AXI4-Lite set-up and counters against scapy's"
	@echo "               cases, dv/tests/cases/gate_top_lab.hex); GATE_TESTS='reset|top' one"
	@echo "variables: CONFIG=$(CONFIG) (edge_switch|lab_min), BUILD=$(BUILD)"

# ----------------------------------------------------------------------------------------------
# lint
# ----------------------------------------------------------------------------------------------

lint: lint-format lint-common lint-top lint-sw doc

lint-format:
	@$(VERIBLE_FORMAT) --flagfile=lint/verible-format.flags --inplace --verify $(SV_FILES) \
	  || { echo "lint: files above need 'make format FILES=...'"; exit 1; }
	@echo "lint: format OK ($(words $(SV_FILES)) files)"

lint-common:
	@set -e; for run in $(COMMON_LINT_RUNS); do \
	  cell=$${run%%:*}; params=$$(echo "$$run" | cut -s -d: -f2- | tr ':' ' '); \
	  pkg=""; case " $(COMMON_PKG_USERS) " in *" $$cell "*) pkg=$(COMMON_PKG);; esac; \
	  sparams=$$(echo "$$params" | sed 's/-G/-G /g'); \
	  for mode in behavioural macros; do \
	    vdef=""; sdef=""; \
	    if [ $$mode = macros ]; then \
	      vdef="+define+$(MACRO_DEFINE) -y $(MACRO_MODELS)"; \
	      sdef="-D$(MACRO_DEFINE) -y $(MACRO_MODELS)"; \
	    fi; \
	    $(VERILATOR) --lint-only -Wall --quiet-stats lint/verilator_waivers.vlt \
	      -y $(COMMON_DIR) $$vdef \
	      --top-module $$cell $$pkg $(COMMON_DIR)/$$cell.sv $$params \
	      || { echo "lint: Verilator failed on $$run ($$mode)"; exit 1; }; \
	    $(SLANG) -f lint/slang.opts -y $(COMMON_DIR) $$sdef --top $$cell $$pkg \
	      $(COMMON_DIR)/$$cell.sv $$sparams > $(BUILD)/slang.log 2>&1 \
	      || { cat $(BUILD)/slang.log; echo "lint: slang failed on $$run ($$mode)"; exit 1; }; \
	  done; \
	done
	@echo "lint: common cells OK ($(words $(COMMON_LINT_RUNS)) parameter sets, 2 modes)"

$(BUILD):
	@mkdir -p $(BUILD)

lint-common lint-top: | $(BUILD)

lint-top:
	@set -e; for cfg in $(CONFIGS); do \
	  value=$$([ $$cfg = lab_min ] && echo 1 || echo 0); \
	  name=ita_pkg::$$([ $$cfg = lab_min ] && echo ITA_CONFIG_LAB_MIN \
	    || echo ITA_CONFIG_EDGE_SWITCH); \
	  for mode in behavioural macros; do \
	    vdef=""; sdef=""; \
	    if [ $$mode = macros ]; then \
	      vdef="+define+$(MACRO_DEFINE) -f dv/common_cells/macro_models.f"; \
	      sdef="-D$(MACRO_DEFINE) -f dv/common_cells/macro_models.f"; \
	    fi; \
	    $(VERILATOR) --lint-only -Wall --quiet-stats lint/verilator_waivers.vlt -f rtl/ita.f $$vdef \
	      --top-module $(TOP) -GCONFIG=$$value \
	      || { echo "lint: Verilator failed on $(TOP) $$cfg ($$mode)"; exit 1; }; \
	    $(SLANG) -f lint/slang.opts -f rtl/ita.f $$sdef --top $(TOP) -G CONFIG=$$name \
	      > $(BUILD)/slang.log 2>&1 \
	      || { cat $(BUILD)/slang.log; echo "lint: slang failed on $(TOP) $$cfg ($$mode)"; \
	           exit 1; }; \
	  done; \
	  echo "lint: $(TOP) $$cfg OK"; \
	done

# Software: the driver with the strict warning set, and the generated register files (C
# header, register tables, register test table) against sw/ita_regs.rdl. The generator's
# Python packages come from the clone's .venv when .ci/run made one, else sw/ makes its own
# virtual environment under BUILD.
SW_VENV ?= $(if $(wildcard .venv/bin/python),$(abspath .venv),$(abspath $(BUILD))/peakrdl-venv)

lint-sw: | $(BUILD)
	@$(MAKE) -s -C sw check BUILD=$(abspath $(BUILD))/sw
	@$(MAKE) -s -C sw regs-check VENV=$(SW_VENV)
	@echo "lint: sw OK"

# Documents: Sphinx builds doc/ to HTML with every warning an error (a malformed table, a broken
# list, an unknown :doc: target). Sphinx comes from the clone's .venv when .ci/run made one, else
# from a virtual environment under BUILD.
SPHINX_PKGS = sphinx==9.0.4
DOC_VENV ?= $(if $(wildcard .venv/bin/sphinx-build),$(abspath .venv),$(abspath $(BUILD))/doc-venv)

$(DOC_VENV)/bin/sphinx-build:
	python3 -m venv $(DOC_VENV)
	$(DOC_VENV)/bin/pip install --quiet $(SPHINX_PKGS)

doc: | $(BUILD) $(DOC_VENV)/bin/sphinx-build
	@$(DOC_VENV)/bin/sphinx-build -q -E -W --keep-going -b html doc $(BUILD)/doc \
	  || { echo "lint: doc: Sphinx warnings above"; exit 1; }
	@echo "lint: doc OK ($$(find doc -name '*.rst' | wc -l) chapters, HTML in $(BUILD)/doc)"

FILES ?= $(SV_FILES)
format:
	$(VERIBLE_FORMAT) --flagfile=lint/verible-format.flags --inplace $(FILES)

# ----------------------------------------------------------------------------------------------
# test
# ----------------------------------------------------------------------------------------------

JOBS ?= $(shell nproc)

# CONFIG on the command line runs the top-level tests in that configuration only.
TEST_CONFIG := $(strip $(if $(filter command line,$(origin CONFIG)),\
  $(if $(filter lab_min,$(CONFIG)),lab,edge)))
test:
	@BUILD=$(BUILD) VERILATOR=$(VERILATOR) JOBS=$(JOBS) ITA_TOP_CONFIG=$(TEST_CONFIG) \
	  bash dv/run_tests.sh '$(TESTS)'

# ----------------------------------------------------------------------------------------------
# elab: RAM wrappers in macro mode (as synthesis sees them); the macros are black boxes read
# from the platform's Liberty files, so a pin-name or width mismatch stops the run.
# ----------------------------------------------------------------------------------------------

# The integrated clock gate's Liberty file, for ita_clock_gate in macro mode.
ELAB_LIBS := $(ADDITIONAL_LIBS) \
  $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
export ELAB_LIBS YOSYS

elab: elab-common elab-top

elab-common: | $(BUILD)
	@mkdir -p $(BUILD)/elab
	@set -e; for run in $(COMMON_ELAB_RUNS); do \
	  cell=$${run%%:*}; params=$$(echo "$$run" | cut -s -d: -f2- | tr ':' ' ' | sed 's/-G/-G /g'); \
	  bash lint/elab.sh $(BUILD)/elab/$$(echo "$$run" | tr ':=' '__').log $$cell \
	    -f rtl/common.f $$params || { echo "elab: failed on $$run"; exit 1; }; \
	done
	@echo "elab: common cells OK ($(words $(COMMON_ELAB_RUNS)) parameter sets)"

elab-top: | $(BUILD)
	@mkdir -p $(BUILD)/elab
	@set -e; for cfg in $(CONFIGS); do \
	  name=ita_pkg::$$([ $$cfg = lab_min ] && echo ITA_CONFIG_LAB_MIN \
	    || echo ITA_CONFIG_EDGE_SWITCH); \
	  bash lint/elab.sh $(BUILD)/elab/$(TOP)_$$cfg.log $(TOP) -f rtl/ita.f -G CONFIG=$$name \
	    || { echo "elab: failed on $(TOP) $$cfg"; exit 1; }; \
	  echo "elab: $(TOP) $$cfg OK"; \
	done

# ----------------------------------------------------------------------------------------------
# formal: every task of every dv/formal/*.sby; a proof that fails, errors or stays undecided
# (UNKNOWN) is a failure.
# ----------------------------------------------------------------------------------------------

FORMAL_JOBS := $(basename $(notdir $(wildcard dv/formal/*.sby)))

formal: | $(BUILD)
	@mkdir -p $(BUILD)/formal
	@[ -n "$(FORMAL_JOBS)" ] || { echo "formal: no proof found"; exit 1; }
	@pass=0; fail=0; for job in $(FORMAL_JOBS); do \
	  tasks=$$(sed -n '/^\[tasks\]/,/^\[/{/^[A-Za-z0-9_]/p}' dv/formal/$$job.sby); \
	  [ -n "$$tasks" ] || tasks="-"; \
	  for task in $$tasks; do \
	    name=$$job; arg=""; \
	    if [ "$$task" != - ]; then name=$${job}_$$task; arg=$$task; fi; \
	    log=$(BUILD)/formal/$$name.log; \
	    if $(SBY) -f -d $(BUILD)/formal/$$name dv/formal/$$job.sby $$arg > $$log 2>&1 \
	       && grep -q "DONE (PASS" $$log; then \
	      echo "PASS $$name"; pass=$$((pass + 1)); \
	    else \
	      echo "FAIL $$name: $$(grep -m1 -E 'Assert failed|DONE|ERROR' $$log) (see $$log)"; \
	      fail=$$((fail + 1)); \
	    fi; \
	  done; \
	done; echo "formal: $$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# ----------------------------------------------------------------------------------------------
# Targets that other scripts provide once they exist; until then they fail with a message, so
# that nothing mistakes them for a pass. perf and sim run dv/perf/run_perf.sh and
# dv/sim/run_sim.sh with the build directory as their argument.
# ----------------------------------------------------------------------------------------------

PERF_SCRIPT := dv/perf/run_perf.sh
SIM_SCRIPT  := dv/sim/run_sim.sh

perf:
	@[ -f $(PERF_SCRIPT) ] || { echo "make perf: not yet implemented ($(PERF_SCRIPT) missing)"; \
	  exit 1; }
	@bash $(PERF_SCRIPT) $(BUILD)

sim:
	@[ -f $(SIM_SCRIPT) ] || { echo "make sim: not yet implemented ($(SIM_SCRIPT) missing)"; \
	  exit 1; }
	@bash $(SIM_SCRIPT) $(BUILD) 1 $(if $(filter lab_min,$(CONFIG)),lab,edge)

# synth: the OpenROAD flow's synthesis for ASAP7 (hierarchical), timed at the slow corner;
# CONFIG=edge_switch (default) or lab_min. Not part of CI (about an hour for Edge-switch).
# UNIT=<module> synthesizes and times that unit alone (its CFG from CONFIG; minutes).
UNIT ?=
synth: | $(BUILD)
	@FLOW_HOME=$(FLOW_HOME) bash syn/run_synth.sh $(CONFIG) \
	  $(BUILD)/synth/$(CONFIG)$(if $(UNIT),_$(UNIT)) $(UNIT)

# coverage: the suite with line and branch coverage, merged and checked (dv/cov/run_coverage.sh).
coverage: | $(BUILD)
	@bash dv/cov/run_coverage.sh $(BUILD)

# mutants: the deliberate test bugs of dv/mutants/mutants.tsv, each on a copy of the tree.
mutants: | $(BUILD)
	@bash dv/mutants/run_mutants.sh $(BUILD)

# pnr: the stock OpenROAD flow to a routed layout of the smallest configuration (lab_min unless
# CONFIG is given), checked by syn/run_pnr.sh: every net routed, no router DRC violation, no
# negative setup or hold slack at the WC and BC corners. UNIT=<module> places one unit alone
# (syn/ita_unit.sdc). Not part of CI (about an hour per 30,000 cells).
PNR_CONFIG := $(if $(filter command line environment,$(origin CONFIG)),$(CONFIG),lab_min)
pnr: | $(BUILD)
	@FLOW_HOME=$(FLOW_HOME) bash syn/run_pnr.sh $(PNR_CONFIG) \
	  $(BUILD)/pnr/$(PNR_CONFIG)$(if $(UNIT),_$(UNIT)) $(UNIT)

# gate: the netlist of `make synth` of the smallest configuration (lab_min unless CONFIG is
# given; run make synth first) in Icarus: out of reset from X, every control output checked
# known, then the top-level test of the netlist through its ports (dv/gate/run_gate.sh;
# GATE_TESTS=reset or top runs one). Not part of CI.
GATE_TESTS ?= reset top
gate: | $(BUILD)
	@FLOW_HOME=$(FLOW_HOME) GATE_TESTS='$(GATE_TESTS)' bash dv/gate/run_gate.sh $(PNR_CONFIG) \
	  $(BUILD)/synth/$(PNR_CONFIG) $(BUILD)/gate/$(PNR_CONFIG)

clean:
	rm -rf $(BUILD)

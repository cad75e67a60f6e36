SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

# Yosys's abc hangs with a long TMPDIR
export TMPDIR := /tmp
FLOW_HOME ?= /opt/orfs/flow

TOP      ?= tul_sched_top
FILELIST ?= rtl/tul_sched.f
JOBS     ?= $(shell nproc)
TIMEOUT  ?= 300
TEST     ?=
SIM      ?=
SEED     ?=
UNIT     ?=
OUT      ?= build/test

TEST_ARGS = --out $(OUT) --jobs $(JOBS) --timeout $(TIMEOUT) $(if $(SIM),--sim $(SIM)) $(if $(SEED),--seed $(SEED))

.PHONY: help lint filelist-check waiver-check elab test unit coverage mutants model formal clean

help:
	@echo "make lint            Verilator -Wall and slang on $(FILELIST) (top $(TOP)), with the waivers in lint/"
	@echo "make filelist-check  fail when an rtl/*.sv or rtl/macros/*.sv file is in no rtl/*.f list"
	@echo "make elab            Yosys read_slang of the whole design, no latch, loop, undriven or multiply driven net"
	@echo "make test            build both testbenches and run dv/tests/regress.list in parallel"
	@echo "make test TEST=name  one test (SEED=n, SIM=verilator or icarus also work, and on the whole list)"
	@echo "make unit UNIT=name  the unit testbench dv/unit/name/tb.f (top tb) with rtl/tul_units.f"
	@echo "make coverage        line and branch coverage of rtl/ (target 90%) and the test plan's cover points,"
	@echo "                     from the Verilator runs of make test, running again only what changed"
	@echo "make mutants         the rows of mutants/table.tsv whose unit is in mutants/units.enabled"
	@echo "make model           the Murphi protocol models in model/ (outside CI)"
	@echo "make formal          every task of formal/*/*.sby, FORMAL_JOBS at once, FORMAL_TIMEOUT seconds each (PROOF=a,b)"
	@echo "make synth           OpenROAD flow synthesis of syn/ in build/syn, timing at WC and BC, summary (about 9 minutes)"
	@echo "make gatesim         Icarus runs of make synth's netlist from X: reset and GATESIM_CYCLES=$(GATESIM_CYCLES), then TEST=smoke unless given"
	@echo "make pnr             OpenROAD flow layout of every unit and gate engine part in build/pnr, extracted and timed (hours, PART=name for one)"
	@echo "make clean           remove build/"
	@echo "Lint a unit alone with: make lint TOP=tul_enqueue FILELIST=rtl/tul_units.f"
	@echo "Variables: JOBS=$(JOBS) TIMEOUT=$(TIMEOUT) (wall-clock seconds per test) OUT=$(OUT) (test build folder)"
	@echo "           FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) (a proof past it fails)"
	@echo "dv/tests/regress.list        NAME SEED [verilator] [icarus], or unit:NAME SEED ..."
	@echo "dv/tests/known_failing.list  NAME or NAME@SEED, then the reason"
	@echo "mutants/table.tsv            drawn by scripts/mutant_draw.py UNIT; test is NAME [SEED],"
	@echo "                             status is active, dropped-build or dropped-line-gone"
	@echo "mutants/waivers.tsv          ID<tab>reason, at most two"

# LINT
SLANG_WAIVERS = $(shell sed -e 's@//.*@@' lint/slang.waivers)
# The library list finds every module but the top by name
LINT_FILES = -f $(FILELIST) $(if $(filter rtl/tul_units.f,$(FILELIST)),rtl/$(TOP).sv)

lint: filelist-check waiver-check
	verilator --lint-only --quiet-stats -Wall -DTUL_SVA --top-module $(TOP) lint/verilator.vlt $(LINT_FILES)
	slang -q -Werror --error-limit=0 -DTUL_SVA $(SLANG_WAIVERS) --top $(TOP) $(LINT_FILES)
	python3 scripts/check_regs_header.py
	@echo "lint: $(TOP) clean"

filelist-check:
	scripts/filelist_check.sh

waiver-check:
	scripts/waiver_check.sh lint/*

# ELABORATION
# The macro models are left out here and each macro is read as a blackbox from its ASAP7
# Liberty file, as synthesis sees it, so the wrappers' port names are checked against the macros.
ELAB_DIR   := build/elab
MACRO_LIBS  = $(patsubst rtl/macros/%.sv,$(FLOW_HOME)/platforms/asap7/lib/NLDM/%.lib,$(shell grep -E '^rtl/macros/fake(ram7|regfile)_[0-9]' $(FILELIST)))
ELAB_SCRIPT = $(foreach lib,$(MACRO_LIBS),read_liberty -lib $(lib);) \
  read_slang -f $(ELAB_DIR)/elab.f --top $(TOP); \
  hierarchy -check -top $(TOP); proc; opt_clean; flatten; opt_clean; \
  check -assert -nolatches; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
  scc -expect 0; \
  write_rtlil $(ELAB_DIR)/design.il

elab: filelist-check
	mkdir -p $(ELAB_DIR)
	grep -v '^rtl/macros/' $(FILELIST) > $(ELAB_DIR)/elab.f
	yosys -q -l $(ELAB_DIR)/yosys.log -p '$(ELAB_SCRIPT)'
	@# read_slang drives a net that nothing assigns with x, so such nets show up as constant x
	@if grep -nE "^  connect .*[0-9]+'[01xz]*x" $(ELAB_DIR)/design.il; then \
	  echo "elab: the nets above have no driver (x in $(ELAB_DIR)/design.il)"; exit 1; fi
	@echo "elab: $(TOP) clean, log in $(ELAB_DIR)/yosys.log"

# SIMULATION
test:
	scripts/run_tests.py $(TEST_ARGS) $(if $(TEST),--test $(TEST))

unit:
	@test -n "$(UNIT)" || { echo "usage: make unit UNIT=name"; exit 2; }
	scripts/run_tests.py $(TEST_ARGS) --test unit:$(UNIT)

# COVERAGE
# make test leaves a coverage data file per Verilator run in $(OUT), and only runs whose build or
# arguments changed since then are run again here.
coverage:
	scripts/run_tests.py --coverage --out $(OUT) --jobs $(JOBS) --timeout $(TIMEOUT)
	scripts/coverage_report.py $(OUT)/verilator/*.dat --info $(OUT)/coverage.info \
	  --uncovered $(OUT)/uncovered.txt

# MUTANTS
mutants:
	scripts/mutant_run.py --jobs $(JOBS) --timeout $(TIMEOUT)

clean:
	rm -rf build

# PROTOCOL MODELS
MODEL_DIR := build/model
MODELS    := $(wildcard model/*.m)

model:
	@command -v rumur >/dev/null 2>&1 || { apt-get update && apt-get install -y rumur; }
	mkdir -p $(MODEL_DIR)
	@for m in $(MODELS); do \
	  name=$$(basename $$m .m); \
	  rumur --deadlock-detection=stuttering $$m -o $(MODEL_DIR)/$$name.c; \
	  gcc -O2 -mcx16 -o $(MODEL_DIR)/$$name $(MODEL_DIR)/$$name.c -lpthread; \
	  timeout 300 $(MODEL_DIR)/$$name > $(MODEL_DIR)/$$name.log 2>&1 || { tail -20 $(MODEL_DIR)/$$name.log; exit 1; }; \
	  grep -q "No error found" $(MODEL_DIR)/$$name.log || { tail -20 $(MODEL_DIR)/$$name.log; exit 1; }; \
	  echo "model $$name: $$(grep -E "states," $(MODEL_DIR)/$$name.log | sed 's/^[[:space:]]*//')"; \
	done

# PROOFS
FORMAL_DIR := build/formal
FORMAL_JOBS ?= $(shell nproc)
FORMAL_TIMEOUT ?= 1500
PROOF ?=

formal:
	scripts/formal_run.py --out $(FORMAL_DIR) --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT) \
	  $(if $(PROOF),--only $(PROOF))

# SYNTHESIS
# The flow runs on a copy of syn/ in build/syn, never inside $(FLOW_HOME).
SYN_DIR     := build/syn
SYN_RESULTS := $(SYN_DIR)/results/asap7/tul_sched_top/base
SYN_REPORTS := $(SYN_DIR)/reports/asap7/tul_sched_top/base
SYN_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/$(SYN_DIR)/config.mk WORK_HOME=$(CURDIR)/$(SYN_DIR) TUL_ROOT=$(CURDIR) \
  NUM_CORES=$(JOBS)

.PHONY: synth
synth:
	rm -rf $(SYN_DIR)
	mkdir -p $(SYN_DIR)
	cp syn/config.mk syn/constraints.sdc $(SYN_DIR)/
	$(SYN_FLOW) synth > $(SYN_DIR)/synth.log 2>&1 || { tail -30 $(SYN_DIR)/synth.log; exit 1; }
	$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing \
	  > $(SYN_DIR)/timing.log 2>&1 || { tail -30 $(SYN_DIR)/timing.log; exit 1; }
	scripts/synth_report.py --reports $(SYN_REPORTS) --results $(SYN_RESULTS) | tee $(SYN_DIR)/summary.txt

# LAYOUT
# The block is far over the cells that the flow routes whole on these machines, so every unit,
# every part of the gate engine and the reset synchronizer is laid out as its own top from the
# same config and SDC as make synth. PNR_JOBS layouts run at once, largest first, each on
# PNR_CORES threads, and each is then extracted and timed at both corners. PART=name runs one.
PNR_DIR   := build/pnr
PNR_JOBS  ?= 3
PNR_CORES ?= 3
PNR_PARTS := gate_executor buffer_mgr shaper_bank gate_compiler regfile tx_select gate_change \
  enqueue gate_output preempt_ctrl gate_timebase gate_ram_arb gate_modreduce reset_sync
PART      ?=
PNR_RUN    = $(or $(PART),$(PNR_PARTS))
# The flow's own steps must run in order, one at a time, and stop at the first error.
PNR_FLOW   = $(MAKE) --no-print-directory -j 1 --no-keep-going -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/$(PNR_DIR)/$*/config.mk WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* \
  TUL_PART=$* TUL_ROOT=$(CURDIR) NUM_CORES=$(PNR_CORES)

.PHONY: pnr
pnr:
	@for part in $(PNR_RUN); do \
	  test -n "$$(echo ' $(PNR_PARTS) ' | grep -F " $$part ")" || { echo "pnr: no part $$part"; exit 2; }; \
	done
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-part/,$(PNR_RUN)) || true
	scripts/pnr_report.py --pnr $(PNR_DIR) --rtl rtl $(if $(PART),--only) $(PNR_RUN) \
	  | tee $(PNR_DIR)/summary.txt

pnr-part/%:
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*
	cp syn/config.mk syn/constraints.sdc $(PNR_DIR)/$*/
	@echo "pnr: $* started $$(date +%T), log in $(PNR_DIR)/$*/flow.log"
	$(PNR_FLOW) route > $(PNR_DIR)/$*/flow.log 2>&1 || { echo "pnr: $* failed"; tail -30 $(PNR_DIR)/$*/flow.log; exit 1; }
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report \
	  > $(PNR_DIR)/$*/report.log 2>&1 || { echo "pnr: $* report failed"; tail -30 $(PNR_DIR)/$*/report.log; exit 1; }
	@echo "pnr: $* finished $$(date +%T)"

# GATE LEVEL
# The synthesized netlist of make synth replaces the RTL under the top-level testbench. Icarus
# starts every net at X, and TUL_GATE_LEVEL adds the check that the control outputs are known.
# The netlist runs at about 5 cycles a second in Icarus, against about 700 for the RTL, so the
# reset run stops GATESIM_CYCLES after the release and the default test is the short smoke.
GATESIM_DIR     := build/gatesim
GATESIM_NETLIST := $(SYN_RESULTS)/1_2_yosys.v
GATESIM_TEST     = $(or $(TEST),smoke)
GATESIM_CYCLES  ?= 100
GATESIM_LIMIT   ?= 3600
GATESIM_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# One run of the netlist: log name, then plusargs. An error line, a missing TEST PASSED or the
# wall-clock limit of GATESIM_LIMIT seconds fails it.
define gatesim_run
@start=$$(date +%s); status=0; \
	timeout $(GATESIM_LIMIT) vvp -n $(GATESIM_DIR)/tul_tb.vvp $(2) > $(GATESIM_DIR)/$(1).log 2>&1 || status=$$?; \
	echo "gatesim: $(1) ran $$(( $$(date +%s) - start )) s, log in $(GATESIM_DIR)/$(1).log"; \
	if [ $$status -eq 124 ]; then echo "gatesim: $(1) stopped at the limit of $(GATESIM_LIMIT) s"; exit 1; fi; \
	if grep -qE '^\s*(\[[^]]*\]\s*)?(ERROR|FATAL|VVP ERROR)' $(GATESIM_DIR)/$(1).log; then \
	  grep -m5 -E '(ERROR|FATAL)' $(GATESIM_DIR)/$(1).log; exit 1; fi; \
	grep -q '^\s*TEST PASSED' $(GATESIM_DIR)/$(1).log || { tail -20 $(GATESIM_DIR)/$(1).log; exit 1; }; \
	echo "gatesim: $(1) passed"
endef

.PHONY: gatesim
gatesim:
	@test -f $(GATESIM_NETLIST) || { echo "gatesim: no netlist at $(GATESIM_NETLIST), run make synth"; exit 1; }
	mkdir -p $(GATESIM_DIR)
	@# The packages and macro models come from the RTL list, every module from the netlist.
	{ grep -e '^+' -e '_pkg\.sv$$' -e '^rtl/macros/' $(FILELIST); \
	  echo $(GATESIM_CELLS) $(GATESIM_NETLIST) | tr ' ' '\n'; \
	  cat dv/tb/tul_tb.f; } > $(GATESIM_DIR)/files.f
	iverilog -g2012 -DTUL_GATE_LEVEL -s tul_tb -o $(GATESIM_DIR)/tul_tb.vvp -c $(GATESIM_DIR)/files.f \
	  > $(GATESIM_DIR)/build.log 2>&1 || { tail -30 $(GATESIM_DIR)/build.log; exit 1; }
	$(call gatesim_run,reset,+test=smoke +gate_cycles=$(GATESIM_CYCLES))
	$(call gatesim_run,$(GATESIM_TEST),+test=$(GATESIM_TEST))

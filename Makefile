# Arroyo-PMU: lint, test and elaboration checks of both shipped configurations.
# Each target fails when a tool it needs is missing.

CONFIGS   := phone bringup
BUILD     := build
SV_FILES   = $(shell git ls-files 'rtl/*.sv' 'rtl/*.svh' 'dv/*.sv' 'dv/*.svh' 2>/dev/null)
ASAP7_SEQ_LIB ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
# RAM macros: the project's simulation models (lint and simulation) and the macros' Liberty views
# (elaboration, where each macro is a black box)
RAM_MODELS    := dv/models/fakeram7_128x64.sv
RAM_LIBS      ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_128x64.lib

.PHONY: all lint test elab synth tools lint-verilator lint-slang lint-format lint-sw lint-columns
.PHONY: clean
.PHONY: mutants

all: lint test elab

# The test command (make lint test elab coverage formal mutants): lint and elab run beside test
# (two goals at a time); coverage, formal (which reports the proofs that test ran) and mutants
# (which takes the unmutated verdicts of its named tests from test: ARP_TEST_RUN names this make
# run) wait for test, and mutants runs beside coverage. Alone, each goal runs as before. The
# runners' own make calls get no share of this make's job slots.
ifneq ($(filter test,$(MAKECMDGOALS)),)
MAKEFLAGS += -j2
formal: test
mutants: test
ifneq ($(filter mutants,$(MAKECMDGOALS)),)
export ARP_TEST_RUN := $(shell date +%s.%N)-$(shell echo $$PPID)
endif
endif
NO_JOBSERVER := env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL

tools:
	@for t in verilator slang verible-verilog-format yosys gcc python3; do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# ---------------------------------------------------------------------------------------------
# lint: Verilator -Wall and slang on each configuration (waivers in lint/verilator.vlt, each
# with its reason), Verible's format check, the C driver with -Werror, and no source line past
# 100 columns
# ---------------------------------------------------------------------------------------------
lint: tools lint-verilator lint-slang lint-format lint-sw lint-columns

lint-verilator:
	@for c in $(CONFIGS); do \
	  echo "verilator -Wall: arp_pmu_$$c"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f rtl/arp_pmu_$$c.f $(RAM_MODELS) \
	    --top-module arp_pmu_$$c || exit 1; done

lint-slang:
	@mkdir -p $(BUILD)/lint
	@for c in $(CONFIGS); do \
	  echo "slang: arp_pmu_$$c"; \
	  slang -f rtl/arp_pmu_$$c.f $(RAM_MODELS) --top arp_pmu_$$c > $(BUILD)/lint/slang_$$c.log 2>&1; \
	  rc=$$?; cat $(BUILD)/lint/slang_$$c.log; \
	  [ $$rc -eq 0 ] || exit 1; \
	  ! grep -q "warning:" $(BUILD)/lint/slang_$$c.log || { echo "slang warnings"; exit 1; }; \
	done

lint-format:
	@echo "verible format check: $(words $(SV_FILES)) files"
	@[ -n "$(SV_FILES)" ] || { echo "no SystemVerilog files found"; exit 1; }
	@fail=0; for f in $(SV_FILES); do \
	  verible-verilog-format --flagfile=lint/verible_format.flags --verify $$f >/dev/null 2>&1 \
	    || { echo "not formatted: $$f"; fail=1; }; done; exit $$fail

# Source files held to 100 columns: the code of rtl/, dv/, sw/ and syn/ (SystemVerilog, file
# lists, Python, SymbiYosys, Tcl, SDC, C, Verilator waivers). Not checked: the test lists, known
# failure lists and the coverage exclusion table, tables of one record a line. grep's status 1
# (no long line) passes; a match or an error fails.
COL_FILES = $(shell git ls-files 'rtl/*' 'dv/*' 'sw/*' 'syn/*' 2>/dev/null | \
	  grep -E '\.(sv|svh|v|vh|f|py|sby|tcl|sdc|c|h|vlt)$$')

lint-columns:
	@echo "line length check (100 columns): $(words $(COL_FILES)) files"
	@[ -n "$(COL_FILES)" ] || { echo "no source files found"; exit 1; }
	@out=$$(grep -n '.\{101,\}' $(COL_FILES)); rc=$$?; [ $$rc -eq 1 ] || \
	  { echo "$$out"; echo "lines past 100 columns (or grep failed: status $$rc)"; exit 1; }

lint-sw:
	@mkdir -p $(BUILD)/lint
	gcc -std=c99 -Wall -Wextra -Werror -pedantic -Isw -c sw/arp_pmu_drv.c -o $(BUILD)/lint/drv.o

# ---------------------------------------------------------------------------------------------
# test: every self-checking test in dv/**/tests.txt, fixed seeds; then the merged functional
# coverage of the top-level tests (every mode pair on every domain, a deny at every chain
# position in both distributor modes), which fails naming every hole. When formal is among the
# goals, the test runner also runs the proofs in its pool (ARP_FORMAL_RUN names this make run)
# and formal reports their results: a proof's failure still fails formal, not test.
# ---------------------------------------------------------------------------------------------
ifneq ($(filter formal,$(MAKECMDGOALS)),)
export ARP_FORMAL_RUN := $(shell date +%s.%N)-$(shell echo $$PPID)
endif
test: tools
	@command -v verilator_coverage >/dev/null || { echo "missing tool: verilator_coverage"; exit 1; }
	@$(NO_JOBSERVER) python3 dv/run_tests.py; rc=$$?; python3 dv/cov_check.py || exit 1; exit $$rc

# ---------------------------------------------------------------------------------------------
# elab: Yosys reads each configuration through slang; fails on any latch, combinational loop,
# undriven or multiply driven net. The RAM macros are black boxes from their Liberty views, and
# each configuration must hold its number of macro tiles (Phone: the trace buffer's 1,024 x 64 in
# eight and the statistics totals' 24 words of 509 bits in eight; Bring-up: the trace buffer's
# 128 x 64 in one, the statistics totals in flops)
# ---------------------------------------------------------------------------------------------
RAM_TILES_phone   := 16
RAM_TILES_bringup := 1
elab: tools
	@[ -f "$(ASAP7_SEQ_LIB)" ] || { echo "missing ASAP7 Liberty: $(ASAP7_SEQ_LIB)"; exit 1; }
	@for f in $(RAM_LIBS); do [ -f "$$f" ] || { echo "missing RAM macro Liberty: $$f"; exit 1; }; done
	@mkdir -p $(BUILD)/elab
	@for c in $(CONFIGS); do \
	  echo "yosys elab: arp_pmu_$$c"; \
	  tiles=$(RAM_TILES_bringup); [ $$c = phone ] && tiles=$(RAM_TILES_phone); \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/elab_$$c.log -p " \
	    read_liberty -lib $(ASAP7_SEQ_LIB); \
	    $(foreach f,$(RAM_LIBS),read_liberty -lib $(f);) \
	    read_slang -D SYNTHESIS -f rtl/arp_pmu_$$c.f --top arp_pmu_$$c; \
	    hierarchy -check -top arp_pmu_$$c; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    select -assert-count $$tiles t:fakeram7_128x64; \
	    check -assert" || { echo "elab failed: see $(BUILD)/elab/elab_$$c.log"; exit 1; }; \
	done
	@echo "elab: no latch, combinational loop, undriven or multiply driven net; RAM macros black boxes"

# ---------------------------------------------------------------------------------------------
# synth (outside the per-landing checks): the OpenROAD flow synthesizes one configuration for
# ASAP7 (CONFIG=phone, the default, or CONFIG=bringup) into build/synth_<config>/, times the
# netlist at the slow corner before placement (syn/sta_synth.tcl) and checks the reports
# (syn/flow_report.py synth: fails on negative slack, an unconstrained endpoint the constraints
# do not name, a missing report or an unparsed line)
# ---------------------------------------------------------------------------------------------
CONFIG  ?= phone
SYN_DIR := $(BUILD)/synth_$(CONFIG)
SYN_FLOW = env -u MAKEFLAGS -u MAKELEVEL -u MAKEOVERRIDES $(MAKE) --no-print-directory \
	  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config_$(CONFIG).mk \
	  PROJECT_ROOT=$(CURDIR) NUM_CORES=$(SYN_CORES)
SYN_CORES ?= 2

synth:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || \
	  { echo "missing OpenROAD flow: FLOW_HOME"; exit 1; }
	@[ -f syn/config_$(CONFIG).mk ] || { echo "unknown CONFIG=$(CONFIG)"; exit 1; }
	@mkdir -p $(SYN_DIR)
	@echo "flow synthesis: arp_pmu_$(CONFIG) (log $(SYN_DIR)/synth.log)"
	@cd $(SYN_DIR) && $(SYN_FLOW) synth > synth.log 2>&1 || \
	  { tail -20 synth.log; echo "synthesis failed"; exit 1; }
	@echo "timing before placement, slow corner (log $(SYN_DIR)/sta.log)"
	@cd $(SYN_DIR) && $(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta_synth.tcl \
	  RUN_LOG_NAME_STEM=sta_synth > sta.log 2>&1 || \
	  { tail -20 sta.log; echo "timing failed"; exit 1; }
	python3 syn/flow_report.py synth $(SYN_DIR) arp_pmu_$(CONFIG)

# ---------------------------------------------------------------------------------------------
# synth-units (outside the per-landing checks): the flow's synthesis of one configuration with
# its hierarchy kept (SYNTH_HIERARCHICAL=1 and SYNTH_MINIMUM_KEEP_SIZE=0: every module instance
# kept, so nothing is optimized across a module boundary) into build/units_<config>/, then the
# cells and area per unit (syn/flow_report.py units: each rtl/ folder, a common cell counted
# in the unit that instantiates it). The flow stops after its synthesis step: the netlist is for
# this table only (the constraints' instance search needs the flattened netlist of make synth
# and make pnr).
# ---------------------------------------------------------------------------------------------
UNITS_DIR := $(BUILD)/units_$(CONFIG)
.PHONY: synth-units

synth-units:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || \
	  { echo "missing OpenROAD flow: FLOW_HOME"; exit 1; }
	@[ -f syn/config_$(CONFIG).mk ] || { echo "unknown CONFIG=$(CONFIG)"; exit 1; }
	@rm -rf $(UNITS_DIR) && mkdir -p $(UNITS_DIR)
	@echo "hierarchical flow synthesis: arp_pmu_$(CONFIG) (log $(UNITS_DIR)/synth.log)"
	@cd $(UNITS_DIR) && $(SYN_FLOW) SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0 \
	  results/asap7/arp_pmu_$(CONFIG)/base/1_2_yosys.v > synth.log 2>&1 || \
	  { tail -20 synth.log; echo "synthesis failed"; exit 1; }
	python3 syn/flow_report.py units $(UNITS_DIR) arp_pmu_$(CONFIG)

# ---------------------------------------------------------------------------------------------
# pnr (outside the per-landing checks): the layout of the smallest shipped configuration,
# Bring-up, unit by unit (it synthesizes above the 40,000 cells up to which it is laid out
# whole), then make gate. pnr-units: syn/pnr_units.py takes every distinct module instance of
# arp_pmu_top in the Bring-up elaboration with its parameters (a repeated unit once), and lays
# each out with the stock OpenROAD flow from one settings file (syn/config_unit.mk, UNIT=<unit>)
# and one constraints file (syn/constraints_unit.sdc) into build/pnr_units/<unit>/; then
# syn/sta_final.tcl times it per corner (WC slow, BC fast; setup and hold, propagated clocks,
# extracted parasitics) and counts unrouted nets, and syn/flow_report.py pnr --unit checks the
# reports (fails on an unrouted net, a router DRC violation, negative slack, an unconstrained
# endpoint the constraints do not name, a missing report or an unparsed line). PNR_CORES
# (default 4) bounds the flow threads of all units together; PNR_UNITS=<unit ...> runs only
# those units. pnr-flow: the same flow, timing and checks on the whole block (syn/config_bringup.mk,
# syn/constraints.sdc) into build/pnr_bringup/, the method below 40,000 cells.
# gate: the Bring-up netlist of the flow's synthesis of the whole block (build/pnr_bringup/,
# synthesized first if missing or out of date) in Icarus with the platform's standard-cell
# models: dv/gate/ bench, start from X, reset values, every output known after reset, one
# top-level directed test.
# ---------------------------------------------------------------------------------------------
PNR_CONFIG  := bringup
PNR_DESIGN  := arp_pmu_$(PNR_CONFIG)
PNR_DIR     := $(BUILD)/pnr_$(PNR_CONFIG)
PNR_CORES   ?= 4
PNR_FLOW     = env -u MAKEFLAGS -u MAKELEVEL -u MAKEOVERRIDES $(MAKE) --no-print-directory \
	  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config_$(PNR_CONFIG).mk \
	  PROJECT_ROOT=$(CURDIR) NUM_CORES=$(PNR_CORES)
GATE_DIR    := $(PNR_DIR)/gate
GATE_TIMEOUT ?= 3600
GATE_NETLIST ?= $(PNR_DIR)/results/asap7/$(PNR_DESIGN)/base/1_2_yosys.v
ASAP7_CELLS  = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/, \
	  asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
	  asap7sc7p5t_SIMPLE_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
	  asap7sc7p5t_SEQ_RVT_TT_220101.v)

PNR_UNITS_DIR := $(BUILD)/pnr_units
PNR_UNITS    ?=

.PHONY: pnr gate pnr-flow pnr-units

pnr-units:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || \
	  { echo "missing OpenROAD flow: FLOW_HOME"; exit 1; }
	@command -v slang >/dev/null || { echo "missing tool: slang"; exit 1; }
	@mkdir -p $(PNR_UNITS_DIR)
	@echo "unit-by-unit layout of $(PNR_DESIGN) (log $(PNR_UNITS_DIR)/run.log)"
	@rm -f $(PNR_UNITS_DIR)/run.rc
	@{ PNR_CORES=$(PNR_CORES) FLOW_HOME=$(FLOW_HOME) python3 syn/pnr_units.py run \
	  $(PNR_UNITS_DIR) $(PNR_UNITS) 2>&1; echo $$? > $(PNR_UNITS_DIR)/run.rc; } | \
	  tee $(PNR_UNITS_DIR)/run.log; [ "$$(cat $(PNR_UNITS_DIR)/run.rc)" = 0 ]

pnr-flow:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || \
	  { echo "missing OpenROAD flow: FLOW_HOME"; exit 1; }
	@mkdir -p $(PNR_DIR)
	@echo "flow layout: $(PNR_DESIGN) (log $(PNR_DIR)/flow.log)"
	@cd $(PNR_DIR) && $(PNR_FLOW) >> flow.log 2>&1 || \
	  { tail -30 flow.log; echo "layout failed"; exit 1; }
	@echo "timing and routing check of the routed design (log $(PNR_DIR)/sta.log)"
	@cd $(PNR_DIR) && $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta_final.tcl \
	  RUN_LOG_NAME_STEM=sta_final > sta.log 2>&1 || \
	  { tail -20 sta.log; echo "timing failed"; exit 1; }
	python3 syn/flow_report.py pnr $(PNR_DIR) $(PNR_DESIGN)

pnr:
	@rc=0; $(MAKE) --no-print-directory pnr-units || rc=1; \
	  $(MAKE) --no-print-directory gate || rc=1; \
	  [ $$rc -eq 0 ] || { echo "pnr: FAILED"; exit 1; }; echo "pnr: passed"

gate:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || \
	  { echo "missing OpenROAD flow: FLOW_HOME"; exit 1; }
	@for t in iverilog vvp; do command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; \
	  done
	@for f in $(ASAP7_CELLS); do [ -f $$f ] || { echo "missing cell models: $$f"; exit 1; }; done
	@mkdir -p $(GATE_DIR)
	@echo "flow synthesis for the gate-level check (log $(PNR_DIR)/synth.log)"
	@cd $(PNR_DIR) && $(PNR_FLOW) synth >> synth.log 2>&1 || \
	  { tail -20 synth.log; echo "synthesis failed"; exit 1; }
	@[ -f $(GATE_NETLIST) ] || { echo "missing netlist $(GATE_NETLIST)"; exit 1; }
	@echo "gate-level simulation: $(GATE_NETLIST) (log $(GATE_DIR)/sim.log)"
	@iverilog -g2012 -o $(GATE_DIR)/arp_gate_tb.vvp -s arp_gate_tb dv/gate/arp_gate_tb.sv \
	  $(GATE_NETLIST) $(ASAP7_CELLS) $(RAM_MODELS) > $(GATE_DIR)/compile.log 2>&1 || \
	  { tail -20 $(GATE_DIR)/compile.log; echo "gate: compile failed"; exit 1; }
	@timeout $(GATE_TIMEOUT) vvp -n $(GATE_DIR)/arp_gate_tb.vvp > $(GATE_DIR)/sim.log 2>&1; \
	  grep "^arp_gate_tb:" $(GATE_DIR)/sim.log; \
	  grep -q "^arp_gate_tb: PASS" $(GATE_DIR)/sim.log && \
	  ! grep -q "^arp_gate_tb: \(FAIL\|ERROR\)" $(GATE_DIR)/sim.log || \
	  { echo "gate: FAILED (see $(GATE_DIR)/sim.log)"; exit 1; }

# ---------------------------------------------------------------------------------------------
# mutants: every mutant of dv/mutants/mutants.tsv (deliberate one-line test bugs) applied to a
# copy in build/mutants/<id>/ and run against its named test, 8 at a time, after each named test
# has passed unmutated (reusing the models make test built); fails on a survivor without a
# recorded equivalence proof or waiver, on an error (build failure, crash, wall-clock time-out:
# never a kill) and on a stale table row. MUTANTS_ARGS=<ids> runs only those mutants.
# ---------------------------------------------------------------------------------------------
mutants: tools
	@for t in sby eqy yices-smt2 bitwuzla; do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done
	$(NO_JOBSERVER) python3 dv/mutants/run_mutants.py $(MUTANTS_ARGS)

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------------------------------------
# formal: every SymbiYosys proof in dv/formal (a .sby per proof: a prove task, unbounded, and a
# cover task), run in parallel into build/formal/; one line per proof; fails on any proof that
# is not PASS (a failed assertion, an unreached cover, an undecided proof, an error, a time-out)
# ---------------------------------------------------------------------------------------------
.PHONY: formal

formal:
	@for t in sby yosys yosys-abc yices-smt2 bitwuzla python3; do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done
	@python3 dv/formal/run_formal.py

# ---------------------------------------------------------------------------------------------
# coverage: runs test once (the unit and Bring-up builds carry Verilator's line and branch
# coverage, and test checks the cover points of the test plans), then dv/coverage/cov_report.py:
# line and branch coverage of rtl/ over the passing tests, per unit and in total, with the
# exclusions of dv/coverage/exclusions.txt (each with its reason); fails below 90 % of lines or of
# branches, on missing data, on a stale exclusion and on an excluded point that was hit
# ---------------------------------------------------------------------------------------------
.PHONY: coverage
coverage: test
	@python3 dv/coverage/cov_report.py

# Fumaria-TDEC build and test

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build

# Builds
BUILDS := large small
TOP_large := ftd_large
TOP_small := ftd_small
FLIST_large := rtl/ftd_large.f
FLIST_small := rtl/ftd_small.f
MEMORY_LIMIT_large := 2600000
MEMORY_LIMIT_small := 1250000

# Tools
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
STA ?= sta
OPENROAD ?= openroad
IVERILOG ?= iverilog
VVP ?= vvp
PYTHON ?= python3
export TMPDIR := /tmp

# Checkers, with the bind file last
SVA_FILES := $(filter-out rtl/sva/ftd_bind.sv,$(wildcard rtl/sva/*.sv)) rtl/sva/ftd_bind.sv

# Lint options
# Verilog files are read as Verilog-2005, checker and testbench files as SystemVerilog.
VERILATOR_LANGUAGE := --default-language 1364-2005 +1800-2017ext+sv
LINT_WAIVERS := syn/lint/verilator.vlt
LINT_SVA_WAIVERS := syn/lint/verilator_sva.vlt
SLANG_FLAGS := -Irtl/include --map-keyword-version "1364-2005+$(CURDIR)/rtl/**/*.v" -Wextra -Werror

# Options for unit testbenches
VERILATOR_TB_FLAGS := --binary --timing --assert -Wall -j 0 \
  --x-assign unique --x-initial unique $(VERILATOR_LANGUAGE) -Irtl/include \
  $(LINT_WAIVERS) $(LINT_SVA_WAIVERS)
SIM_FLAGS := +verilator+rand+reset+2

# Recursion unit timed by synth-acs
ACS_TOP ?= ftd_siso_unit
ACS_LOGMAP ?= 1

UNIT_TESTS :=
TOP_TESTS :=

include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/harness/harness.mk)
include dv/mutants/mutants.mk
include syn/pnr/pnr.mk
include dv/gates/gates.mk

.PHONY: help lint elab test test-unit perf synth synth-acs clean \
  $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix synth-,$(BUILDS)) \
  $(addprefix check-top-,$(BUILDS)) $(addprefix sta-,$(BUILDS))

help:
	@echo "Targets:"
	@echo "  lint       Verilator -Wall and slang on both builds, with and without checkers"
	@echo "  elab       Yosys elaboration of both builds, failing on latches, loops and bad drivers"
	@echo "  test       unit tests (UNIT_TESTS), then top-level tests (TOP_TESTS)"
	@echo "  test-unit  unit tests only"
	@echo "  perf       throughput of both builds at N = 8920, rate 1/3, 8 fixed iterations"
	@echo "  synth      ASAP7 synthesis of both builds with cells per unit, memory and timing"
	@echo "  sta-BUILD  slow-corner timing of one synthesized build at 3.0 ns"
	@echo "  pnr        unit layouts with the OpenROAD flow and their sign-off table"
	@echo "  gates      reset from X in Icarus and one harness test on the small netlist"
	@echo "  synth-acs  synthesis and slow-corner timing of one recursion unit and its ACS loop"
	@echo "  mutants    deliberate one-line bugs on copies of the RTL, each run against its test"
	@echo "  clean      remove $(BUILD)"
	@echo "Variables: BUILD=$(BUILD) ACS_TOP=$(ACS_TOP) ACS_LOGMAP=$(ACS_LOGMAP)"
	@echo "Unit tests: $(UNIT_TESTS)"
	@echo "Top-level tests: $(TOP_TESTS)"

# Every target that reads a build first checks that its top exists
$(addprefix check-top-,$(BUILDS)): check-top-%:
	@if [ ! -f rtl/top/$(TOP_$*).v ]; then \
	  echo "ERROR: build $*: top module file rtl/top/$(TOP_$*).v is missing"; exit 1; fi
	@if ! grep -qx "rtl/top/$(TOP_$*).v" $(FLIST_$*); then \
	  echo "ERROR: build $*: $(FLIST_$*) does not list rtl/top/$(TOP_$*).v"; exit 1; fi

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%: check-top-%
	@mkdir -p $(BUILD)/lint
	@echo "lint $*: verilator"
	$(VERILATOR) --lint-only -Wall $(VERILATOR_LANGUAGE) -Irtl/include $(LINT_WAIVERS) \
	  -f $(FLIST_$*) --top-module $(TOP_$*) 2>&1 | tee $(BUILD)/lint/$*_verilator.log
	@echo "lint $*: verilator with checkers"
	$(VERILATOR) --lint-only -Wall $(VERILATOR_LANGUAGE) -Irtl/include $(LINT_WAIVERS) \
	  $(LINT_SVA_WAIVERS) -f $(FLIST_$*) $(SVA_FILES) --top-module $(TOP_$*) 2>&1 \
	  | tee $(BUILD)/lint/$*_verilator_sva.log
	@echo "lint $*: slang"
	$(SLANG) $(SLANG_FLAGS) -f $(FLIST_$*) --top $(TOP_$*) 2>&1 | tee $(BUILD)/lint/$*_slang.log
	@echo "lint $*: slang with checkers"
	$(SLANG) $(SLANG_FLAGS) -f $(FLIST_$*) $(SVA_FILES) --top $(TOP_$*) 2>&1 \
	  | tee $(BUILD)/lint/$*_slang_sva.log
	@echo "lint $*: PASS"

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%: check-top-%
	@mkdir -p $(BUILD)/elab
	@echo "elab $*: yosys"
	ELAB_NAME=$* ELAB_TOP=$(TOP_$*) ELAB_FLIST=$(FLIST_$*) \
	  $(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl

# Run a list of test targets, count the results and fail on any failure
define run_tests
	@passed=0; failed=0; failures=""; \
	for target in $(1); do \
	  echo "=== $$target"; \
	  if $(MAKE) --no-print-directory $$target; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); failures="$$failures $$target"; \
	  fi; \
	done; \
	if [ -z "$(strip $(1))" ]; then \
	  echo "ERROR: no tests registered"; failed=$$((failed + 1)); fi; \
	if [ -n "$(2)" ] && [ -z "$(strip $(TOP_TESTS))" ]; then \
	  echo "ERROR: no top-level tests, dv/harness/harness.mk is missing or adds none"; \
	  failed=$$((failed + 1)); failures="$$failures top-level"; fi; \
	if [ $$failed -ne 0 ]; then echo "failed:$$failures"; fi; \
	echo "test: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
endef

test:
	$(call run_tests,$(UNIT_TESTS) $(TOP_TESTS),top)

test-unit:
	$(call run_tests,$(UNIT_TESTS),)

perf: harness-perf

synth: $(addprefix synth-,$(BUILDS))

$(addprefix synth-,$(BUILDS)): synth-%: check-top-%
	@if [ -z "$$FLOW_HOME" ]; then echo "ERROR: FLOW_HOME must point at the OpenROAD flow"; exit 1; fi
	@mkdir -p $(BUILD)/synth/$*
	@echo "synth $*: yosys, log in $(BUILD)/synth/$*/yosys.log"
	SYNTH_TOP=$(TOP_$*) SYNTH_OUT=$(BUILD)/synth/$* SYNTH_SOURCES="-f $(FLIST_$*)" \
	  SYNTH_MEMORY_LIST=$(BUILD)/synth/$*/memories.tsv SYNTH_FLATTEN=0 \
	  $(YOSYS) -q -l $(BUILD)/synth/$*/yosys.log -c syn/synth.tcl
	$(PYTHON) syn/report.py --build $* --top $(TOP_$*) --stat $(BUILD)/synth/$*/cells.json \
	  --memories $(BUILD)/synth/$*/memories.tsv --limit $(MEMORY_LIMIT_$*) \
	  | tee $(BUILD)/synth/$*/report.txt
	$(MAKE) --no-print-directory sta-$*

# Slow-corner timing of a synthesized build, failing on negative slack
$(addprefix sta-,$(BUILDS)): sta-%:
	@echo "sta $*: slow corner at 3.0 ns, paths in $(BUILD)/synth/$*/paths.txt"
	STA_TOP=$(TOP_$*) STA_NETLIST=$(BUILD)/synth/$*/netlist.v STA_OUT=$(BUILD)/synth/$* \
	  $(OPENROAD) -no_init -exit syn/sta.tcl > $(BUILD)/synth/$*/sta.log 2>&1 \
	  || { tail -20 $(BUILD)/synth/$*/sta.log; exit 1; }
	grep -E "^(unit|build):" $(BUILD)/synth/$*/sta.log | tee $(BUILD)/synth/$*/timing.txt
	@awk '/^build: worst_slack_ps/ {found = 1; if ($$3 < 0) bad = 1} \
	  /^unit: .*no constrained path/ {bad = 1} \
	  END {if (!found) {print "sta $*: FAIL no worst slack reported"; exit 1} \
	  if (bad) {print "sta $*: FAIL"; exit 1} print "sta $*: PASS"}' $(BUILD)/synth/$*/timing.txt

synth-acs:
	@mkdir -p $(BUILD)/synth/acs
	ACS_TOP=$(ACS_TOP) ACS_LOGMAP=$(ACS_LOGMAP) ACS_OUT=$(BUILD)/synth/acs sh syn/acs/run.sh

clean:
	rm -rf -- "$(BUILD)"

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

# Radix-4 test configurations
# These are ftd_top itself with its parameters overridden, read from the file
# list of the build they otherwise match, under the memory limit of that build.
RADIX4_BUILDS := large-r4 small-r4
TOP_large-r4 := ftd_top
TOP_small-r4 := ftd_top
FLIST_large-r4 := rtl/ftd_large.f
FLIST_small-r4 := rtl/ftd_small.f
PARAMS_large-r4 := -GENGINES=4 -GLANES=2 -GLOGMAP=1 -GRADIX=4
PARAMS_small-r4 := -GENGINES=1 -GLANES=1 -GLOGMAP=0 -GRADIX=4
MEMORY_LIMIT_large-r4 := $(MEMORY_LIMIT_large)
MEMORY_LIMIT_small-r4 := $(MEMORY_LIMIT_small)

# Tools
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
YOSYS ?= yosys
STA ?= sta
OPENROAD ?= openroad
IVERILOG ?= iverilog
VVP ?= vvp
PYTHON ?= python3
export TMPDIR := /tmp

# Radix-4 recursion unit, also linted on its own in both directions
RADIX4_TOP := ftd_siso_unit_radix4
RADIX4_RTL := rtl/siso/ftd_siso_unit_radix4.v rtl/siso/ftd_siso_gamma.v rtl/siso/ftd_siso_acs_radix4.v
RADIX4_SVA := rtl/sva/ftd_siso_radix4_sva.sv

# Checkers, with the bind file last
SVA_FILES := $(filter-out rtl/sva/ftd_bind.sv,$(wildcard rtl/sva/*.sv)) rtl/sva/ftd_bind.sv

# Lint options
# Verilog files are read as Verilog-2005, checker and testbench files as SystemVerilog.
VERILATOR_LANGUAGE := --default-language 1364-2005 +1800-2017ext+sv
LINT_WAIVERS := syn/lint/verilator.vlt
LINT_SVA_WAIVERS := syn/lint/verilator_sva.vlt
SLANG_FLAGS := -Irtl/include --map-keyword-version "1364-2005+$(CURDIR)/rtl/**/*.v" -Wextra -Werror

# Options for unit testbenches
# These testbenches compile to large models that run for seconds, so they are
# built without optimization, which halves the compile time.
VERILATOR_TB_FLAGS := --binary --timing --assert -Wall -j 0 \
  --x-assign unique --x-initial unique $(VERILATOR_LANGUAGE) -Irtl/include -Idv/common \
  $(LINT_WAIVERS) $(LINT_SVA_WAIVERS) -MAKEFLAGS "OPT_FAST=-O0"
SIM_FLAGS := +verilator+rand+reset+2

# Parallel tests
# Under make -j every test target, compile and formal proof takes its slot
# from make's own jobserver, which Verilator's build joins. TEST_JOBS sets the
# number of slots for the tests alone, and BUILD_JOBS the compile jobs of a
# Verilator build run without -j.
TEST_JOBS ?=
BUILD_JOBS ?= 2
TEST_RESULTS := $(BUILD)/results

# Recursion unit timed by synth-acs (ftd_siso_unit or ftd_siso_unit_radix4)
ACS_TOP ?= ftd_siso_unit
ACS_LOGMAP ?= 1
ACS_OUT := $(BUILD)/synth/acs/$(ACS_TOP)_logmap$(ACS_LOGMAP)

# Flags of every Verilator build of a test
# With COVERAGE=1 every test binary carries line, branch and cover point
# counters and writes its own data file, so make coverage only merges what
# make test left behind.
COVERAGE ?= 1
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_REPORT := $(BUILD)/coverage_report
COVERAGE_MIN := 90
COVER_SVA := $(wildcard rtl/sva/ftd_cover_*.sv)
# Merge each model's generated C++ into a fixed number of files, whatever
# BUILD_JOBS is, so that the mutant builds find the cached objects of the test
# builds. Compiling every file apart doubles the compile time of the
# SystemVerilog testbenches, because each file parses the same large headers.
OUTPUT_GROUPS := 4
TEST_BUILD_FLAGS := --build-jobs $(BUILD_JOBS) --output-groups $(OUTPUT_GROUPS) -CFLAGS -I$(CURDIR)/dv/common
ifeq ($(COVERAGE),1)
TEST_BUILD_FLAGS += --coverage-line --coverage-user $(COVER_SVA)
$(shell mkdir -p $(COVERAGE_DIR))
endif
coverage_file = +verilator+coverage+file+$(COVERAGE_DIR)/$(1).dat

# Tests without RTL leave no coverage data
COVERAGE_SKIP := model_selftest harness-model-check

UNIT_TESTS :=
TOP_TESTS :=
HARNESS_EARLY_BINS :=

include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/harness/harness.mk)
include dv/mutants/mutants.mk
include dv/formal/formal.mk
include syn/pnr/pnr.mk
include dv/gates/gates.mk

.PHONY: help lint lint-radix4 elab test test-unit coverage coverage-run perf synth synth-acs clean \
  $(addprefix lint-,$(BUILDS) $(RADIX4_BUILDS)) $(addprefix elab-,$(BUILDS) $(RADIX4_BUILDS)) \
  $(addprefix synth-,$(BUILDS) $(RADIX4_BUILDS)) $(addprefix memory-,$(BUILDS) $(RADIX4_BUILDS)) $(addprefix check-top-,$(BUILDS) $(RADIX4_BUILDS)) $(addprefix sta-,$(BUILDS) $(RADIX4_BUILDS))

help:
	@echo "Targets:"
	@echo "  lint       Verilator -Wall and slang on both builds, both radix-4 configurations and the radix-4 unit"
	@echo "  elab       Yosys elaboration of both builds and both radix-4 configurations, failing on bad drivers"
	@echo "  test       unit tests (UNIT_TESTS), then top-level tests (TOP_TESTS)"
	@echo "  test-unit  unit tests only"
	@echo "  coverage   line, branch and cover point coverage merged from the tests"
	@echo "  lint-CONFIG, elab-CONFIG  one build, or a radix-4 configuration (large-r4, small-r4)"
	@echo "  harness-r4, harness-r4-full  reduced and full top-level tests of the radix-4 configurations"
	@echo "  harness-perf-table  radix-4 stall counts with a random and a stride table at N = 8920"
	@echo "  harness-macros  top-level cases of both builds and both radix-4 configurations on the ASAP7 macro models"
	@echo "  harness-perf-long  throughput of both builds and both radix-4 configurations over at least 8 rounds of the engines"
	@echo "  perf       throughput of both builds and both radix-4 configurations at N = 8920, rate 1/3, 8 fixed iterations"
	@echo "  synth      ASAP7 synthesis of both builds and both radix-4 configurations, with cells per unit, memory and timing"
	@echo "  sta-BUILD  slow-corner timing of one synthesized build at 3.0 ns"
	@echo "  memory-BUILD  macro and flop array bits of one build from its elaboration, against its limit"
	@echo "  pnr        layouts of every block of both builds with the OpenROAD flow and their sign-off table"
	@echo "  gates      reset from X in Icarus and one harness test on the small netlist"
	@echo "  synth-acs  synthesis and slow-corner timing of one recursion unit and its ACS loop"
	@echo "  mutants    deliberate one-line bugs on copies of the RTL, each run against its test"
	@echo "  mutants-equiv  proofs of the mutants marked equivalent, failing on any not proved"
	@echo "  formal     SymbiYosys proofs in dv/formal, each with its result and mode"
	@echo "  clean      remove $(BUILD)"
	@echo "Variables: BUILD=$(BUILD) ACS_TOP=$(ACS_TOP) ACS_LOGMAP=$(ACS_LOGMAP)"
	@echo "Unit tests: $(UNIT_TESTS)"
	@echo "Top-level tests: $(TOP_TESTS)"

# Every target that reads a build first checks that its top exists and
# declares every parameter the build overrides. slang and Yosys ignore an
# override of a parameter that does not exist.
check_top = if [ ! -f rtl/top/$(TOP_$(1)).v ]; then \
	  echo "ERROR: build $(1): top module file rtl/top/$(TOP_$(1)).v is missing"; exit 1; fi; \
	if ! grep -qx "rtl/top/$(TOP_$(1)).v" $(FLIST_$(1)); then \
	  echo "ERROR: build $(1): $(FLIST_$(1)) does not list rtl/top/$(TOP_$(1)).v"; exit 1; fi; \
	for param in $(patsubst -G%,%,$(PARAMS_$(1))); do \
	  if ! grep -Eq "^[[:space:]]*parameter\b.*\b$${param%%=*}\b" rtl/top/$(TOP_$(1)).v; then \
	    echo "ERROR: build $(1): $(TOP_$(1)) has no parameter $${param%%=*}"; exit 1; fi; \
	done

$(addprefix check-top-,$(BUILDS) $(RADIX4_BUILDS)): check-top-%:
	@$(call check_top,$*)

# Under make -j the builds run side by side, each printed whole when it ends
lint:
	@$(MAKE) --no-print-directory --output-sync=target $(addprefix lint-,$(BUILDS) $(RADIX4_BUILDS)) lint-radix4

$(addprefix lint-,$(BUILDS) $(RADIX4_BUILDS)): lint-%: check-top-%
	@mkdir -p $(BUILD)/lint
	@echo "lint $*: verilator"
	$(VERILATOR) --lint-only -Wall $(VERILATOR_LANGUAGE) -Irtl/include $(LINT_WAIVERS) $(PARAMS_$*) \
	  -f $(FLIST_$*) --top-module $(TOP_$*) 2>&1 | tee $(BUILD)/lint/$*_verilator.log
	@echo "lint $*: verilator with checkers"
	$(VERILATOR) --lint-only -Wall $(VERILATOR_LANGUAGE) -Irtl/include $(LINT_WAIVERS) \
	  $(LINT_SVA_WAIVERS) $(PARAMS_$*) -f $(FLIST_$*) $(SVA_FILES) --top-module $(TOP_$*) 2>&1 \
	  | tee $(BUILD)/lint/$*_verilator_sva.log
	@echo "lint $*: slang"
	$(SLANG) $(SLANG_FLAGS) $(PARAMS_$*) -f $(FLIST_$*) --top $(TOP_$*) 2>&1 | tee $(BUILD)/lint/$*_slang.log
	@echo "lint $*: slang with checkers"
	$(SLANG) $(SLANG_FLAGS) $(PARAMS_$*) -f $(FLIST_$*) $(SVA_FILES) --top $(TOP_$*) 2>&1 \
	  | tee $(BUILD)/lint/$*_slang_sva.log
	@echo "lint $*: PASS"

# Lint the radix-4 unit in both directions and both arithmetics
lint-radix4:
	@mkdir -p $(BUILD)/lint
	@for forward in 1 0; do \
	  for logmap in 1 0; do \
	    name=radix4_forward$${forward}_logmap$${logmap}; \
	    params="-GFORWARD=$$forward -GLOGMAP=$$logmap"; \
	    echo "lint radix4 FORWARD=$$forward LOGMAP=$$logmap: verilator"; \
	    $(VERILATOR) --lint-only -Wall $(VERILATOR_LANGUAGE) -Irtl/include $(LINT_WAIVERS) \
	      $$params $(RADIX4_RTL) --top-module $(RADIX4_TOP) 2>&1 | tee $(BUILD)/lint/$${name}_verilator.log; \
	    echo "lint radix4 FORWARD=$$forward LOGMAP=$$logmap: verilator with checkers"; \
	    $(VERILATOR) --lint-only -Wall $(VERILATOR_LANGUAGE) -Irtl/include $(LINT_WAIVERS) \
	      $(LINT_SVA_WAIVERS) $$params $(RADIX4_RTL) $(RADIX4_SVA) --top-module $(RADIX4_TOP) 2>&1 \
	      | tee $(BUILD)/lint/$${name}_verilator_sva.log; \
	    echo "lint radix4 FORWARD=$$forward LOGMAP=$$logmap: slang"; \
	    $(SLANG) $(SLANG_FLAGS) $$params $(RADIX4_RTL) --top $(RADIX4_TOP) 2>&1 \
	      | tee $(BUILD)/lint/$${name}_slang.log; \
	    echo "lint radix4 FORWARD=$$forward LOGMAP=$$logmap: slang with checkers"; \
	    $(SLANG) $(SLANG_FLAGS) $$params $(RADIX4_RTL) $(RADIX4_SVA) --top $(RADIX4_TOP) 2>&1 \
	      | tee $(BUILD)/lint/$${name}_slang_sva.log; \
	  done; \
	done
	@echo "lint radix4: PASS"

elab:
	@$(MAKE) --no-print-directory --output-sync=target $(addprefix elab-,$(BUILDS) $(RADIX4_BUILDS))

$(addprefix elab-,$(BUILDS) $(RADIX4_BUILDS)): elab-%: check-top-%
	@mkdir -p $(BUILD)/elab
	@echo "elab $*: yosys"
	ELAB_NAME=$* ELAB_TOP=$(TOP_$*) ELAB_FLIST=$(FLIST_$*) ELAB_PARAMS="$(PARAMS_$*)" \
	  $(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl

# Run a list of test targets, count the results and fail on any failure.
# A single make runs them all, so that a binary shared by several tests is
# built once. With the top-level tests, the harness builds start first
# because they take longest. They check their top in their own recipe,
# because make -j starts a goal whose prerequisite has just finished only
# after it has started every later goal.
define run_tests
	@rm -rf $(TEST_RESULTS); mkdir -p $(TEST_RESULTS); \
	echo "test: $(words $(1)) targets, $(or $(TEST_JOBS),$(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS))),1) at a time"; \
	$(MAKE) --no-print-directory -k $(if $(TEST_JOBS),-j $(TEST_JOBS)) --output-sync=target \
	  $(if $(2),$(foreach build,$(BUILDS),$(HARNESS_BIN_$(build))) $(HARNESS_EARLY_BINS)) \
	  $(addprefix $(TEST_RESULTS)/,$(addsuffix .pass,$(1))) || true; \
	passed=0; failed=0; failures=""; \
	for target in $(1); do \
	  if [ -f $(TEST_RESULTS)/$$target.pass ]; then \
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

# Mark a test target that passed
$(TEST_RESULTS)/%.pass: %
	@echo "=== $*: PASS"
	@touch $@

test:
	@rm -f $(COVERAGE_DIR)/*.dat
	$(call run_tests,$(UNIT_TESTS) $(TOP_TESTS),top)

# Run the tests whose data is missing, then merge and report
coverage:
	@missing=""; \
	for target in $(filter-out $(COVERAGE_SKIP),$(UNIT_TESTS) $(TOP_TESTS)); do \
	  ls $(COVERAGE_DIR)/$$target.*dat > /dev/null 2>&1 || missing="$$missing $$target"; \
	done; \
	if [ -n "$$missing" ]; then \
	  echo "coverage: no data from$$missing, running them"; \
	  $(MAKE) --no-print-directory coverage-run COVERAGE_RUN="$$missing"; \
	fi
	@mkdir -p $(COVERAGE_REPORT)
	@echo "coverage: merging $$(ls $(COVERAGE_DIR)/*.dat | wc -l) data files"
	$(VERILATOR_COVERAGE) --write $(COVERAGE_REPORT)/merged.dat $(COVERAGE_DIR)/*.dat
	$(PYTHON) dv/coverage/report.py --data $(COVERAGE_REPORT)/merged.dat \
	  --exclusions dv/coverage/exclusions.tsv --points dv/coverage/cover_points.tsv \
	  --min $(COVERAGE_MIN) --missed $(COVERAGE_REPORT)/missed.txt | tee $(COVERAGE_REPORT)/report.txt

coverage-run:
	$(call run_tests,$(COVERAGE_RUN),)

test-unit:
	$(call run_tests,$(UNIT_TESTS),)

perf: harness-perf

synth: $(addprefix synth-,$(BUILDS) $(RADIX4_BUILDS))

$(addprefix synth-,$(BUILDS) $(RADIX4_BUILDS)): synth-%: check-top-%
	@if [ -z "$$FLOW_HOME" ]; then echo "ERROR: FLOW_HOME must point at the OpenROAD flow"; exit 1; fi
	@mkdir -p $(BUILD)/synth/$*
	@echo "synth $*: yosys, log in $(BUILD)/synth/$*/yosys.log"
	SYNTH_TOP=$(TOP_$*) SYNTH_OUT=$(BUILD)/synth/$* SYNTH_SOURCES="$(PARAMS_$*) -f $(FLIST_$*)" \
	  SYNTH_MEMORY_LIST=$(BUILD)/synth/$*/memories.tsv SYNTH_FLATTEN=0 \
	  $(YOSYS) -q -l $(BUILD)/synth/$*/yosys.log -c syn/synth.tcl
	@memory=0; \
	$(PYTHON) syn/report.py --build $* --top $(TOP_$*) --stat $(BUILD)/synth/$*/cells.json \
	  --memories $(BUILD)/synth/$*/memories.tsv --limit $(MEMORY_LIMIT_$*) \
	  | tee $(BUILD)/synth/$*/report.txt || memory=1; \
	$(MAKE) --no-print-directory sta-$*; \
	if [ $$memory -ne 0 ]; then echo "synth $*: FAIL memory over its limit or not counted"; exit 1; fi

# Storage bits of one build from its elaborated hierarchy, without synthesis
$(addprefix memory-,$(BUILDS) $(RADIX4_BUILDS)): memory-%: check-top-%
	@if [ -z "$$FLOW_HOME" ]; then echo "ERROR: FLOW_HOME must point at the OpenROAD flow"; exit 1; fi
	@mkdir -p $(BUILD)/memory/$*
	@echo "memory $*: yosys elaboration, log in $(BUILD)/memory/$*/yosys.log"
	SYNTH_TOP=$(TOP_$*) SYNTH_OUT=$(BUILD)/memory/$* SYNTH_SOURCES="$(PARAMS_$*) -f $(FLIST_$*)" \
	  SYNTH_MEMORY_LIST=$(BUILD)/memory/$*/memories.tsv SYNTH_FLATTEN=0 SYNTH_ELABORATE_ONLY=1 \
	  $(YOSYS) -q -l $(BUILD)/memory/$*/yosys.log -c syn/synth.tcl
	$(PYTHON) syn/report.py --build $* --top $(TOP_$*) --stat $(BUILD)/memory/$*/cells.json \
	  --memories $(BUILD)/memory/$*/memories.tsv --limit $(MEMORY_LIMIT_$*) --elaborated \
	  | tee $(BUILD)/memory/$*/report.txt

# Slow-corner timing of a synthesized build, failing on negative slack
$(addprefix sta-,$(BUILDS) $(RADIX4_BUILDS)): sta-%:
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
	@mkdir -p $(ACS_OUT)
	ACS_TOP=$(ACS_TOP) ACS_LOGMAP=$(ACS_LOGMAP) ACS_OUT=$(ACS_OUT) sh syn/acs/run.sh

clean:
	rm -rf -- "$(BUILD)"
